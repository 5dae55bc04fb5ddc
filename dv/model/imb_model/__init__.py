"""Imabari-PCS reference model"""
