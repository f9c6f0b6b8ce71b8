"""Tiaki-TRG transaction-level reference model."""
