Quads, luma and log2
--------------------

This section is written with the guide and splat units.
