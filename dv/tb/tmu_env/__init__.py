"""Top-level testbench agents for Abbeyleix-TMU."""
