Slice and output map
--------------------

This section is written with the slice and map units.
