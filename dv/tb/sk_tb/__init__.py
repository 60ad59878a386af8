"""Testbench components for sk_top."""
