// Cover points of the test plan, bound into the design.
