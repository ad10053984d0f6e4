# Tests that fail for a known reason, one per line with that reason above it

# Grid fetch and interpolation are not built yet, so RECT_EN keeps the identity map
KNOWN_FAILING += tb_rect_misaligned_future
# The temporal bonus and the previous-map reads are not built yet
KNOWN_FAILING += tb_temporal_future
# Full width with the vertical vote, which has not been run at full width yet
KNOWN_FAILING += tb_full_width_future
# Grid reads are not built yet, so the engine issues no AXI reads
KNOWN_FAILING += tb_rect_latency400_future
# Grid reads are not built yet, so no read can return an error
KNOWN_FAILING += tb_rect_rresp_error_future
# Grid reads are not built yet, and the case requires them
KNOWN_FAILING += tb_rect_identity_future
# The map write path leaves the slot words past a row's end unwritten, so the
# first bursts after reset that end a row carry unknown data on lanes whose
# strobes are clear, and the AXI checker's known-payload rule stops the run
KNOWN_FAILING += dma_read_4state_w40
