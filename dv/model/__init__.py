"""Churu-XBAR transaction-level reference models."""
