"""Isolation cases: eyes with paced deadlines against a best-effort context that holds a unit."""

SCENARIOS = {}
