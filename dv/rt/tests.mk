# remote terminal top-level test targets
