# Tests that fail for a known reason, one per line with that reason above it

# The vertical vote of refinement is not built yet
KNOWN_FAILING += tb_vertical_vote_future
# The vertical vote of refinement is not built yet
KNOWN_FAILING += tb_vertical_vote_planes_future
# Grid fetch and interpolation are not built yet, so RECT_EN keeps the identity map
KNOWN_FAILING += tb_rect_misaligned_future
# The cost unit fetches the previous map, but the read side of the DMA does not
# answer its requests yet, so every word is late and no bonus is applied
KNOWN_FAILING += tb_temporal_future
# Needs grid rectification and the vertical vote, neither built yet
KNOWN_FAILING += tb_full_width_future
# Grid reads are not built yet, so the engine issues no AXI reads
KNOWN_FAILING += tb_rect_latency400_future
# Grid reads are not built yet, so no read can return an error
KNOWN_FAILING += tb_rect_rresp_error_future
# Grid reads are not built yet, and the case requires them
KNOWN_FAILING += tb_rect_identity_future
