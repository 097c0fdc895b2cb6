Grid build
----------

This section is written with the grid unit.
