"""Synthetic stereo scenes and disparity quality."""
