"""Transaction-level models, stimulus and checkers of Salakot-PSD."""
