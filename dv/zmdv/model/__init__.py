"""Bit-exact transaction models of the Zermatt-DSP units."""
