"""Coldwater-DEMOD reference model."""
