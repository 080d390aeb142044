# One line a top-level test: run name, build, python module, test function, simulator options.
