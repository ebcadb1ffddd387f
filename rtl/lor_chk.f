// Bound checkers, simulation and lint only
