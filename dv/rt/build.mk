# remote terminal lint, elaboration and synthesis targets
