// Invariants of the reference and the blend, bound into the units.
