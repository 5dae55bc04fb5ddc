# Recorder macro placement

# Place the macro along the top edge with its pins facing down into the
# standard cells. The macro placer finds no solution in a core this narrow.
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "RM_IHPSG13_1P_512x64_c2_bm_bist"} {
    place_macro -macro_name [$inst getName] -location {57.6 178.76} -orientation R0
  }
}
