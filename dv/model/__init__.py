"""Foligno-RX reference model."""
