"""Reference model of the time engine."""
