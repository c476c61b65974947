"""Bit-accurate transaction-level model of the Yuma-LDPC subsystem."""
