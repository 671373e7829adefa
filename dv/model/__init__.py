"""Bit-exact reference model of the receive DSP."""
