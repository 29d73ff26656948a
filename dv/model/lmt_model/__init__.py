"""Fixed-point transaction-level model of the Lumut-SCL polar list decoder."""
