# Tests that fail for a known reason, one per line with that reason above it
KNOWN_FAILING +=
