"""Delos-MIMO transaction-level and bit-exact models."""
