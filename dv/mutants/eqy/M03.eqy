M42.eqy