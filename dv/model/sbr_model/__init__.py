"""Saraburi-TDMR reference model: bit-exact units, sector composition and the
floating-point detector."""
