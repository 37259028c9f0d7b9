"""Top-level verification environment of Ludza-TM."""
