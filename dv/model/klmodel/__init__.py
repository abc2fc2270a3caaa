"""Transaction-level reference model of the Kladno-LDPC block."""
