# Map write path of gsn_dma

DMA_SOURCES := -Irtl rtl/gsn_dma.v dv/unit/dma/tb_gsn_dma.sv

TESTS += dma_write

dma_write:
	$(call verilator_build,$@,tb_gsn_dma,$(DMA_SOURCES))
	$(call verilator_run,$@)
	$(call expect_line,$(BUILD)/$@/run.log,PASS tb_gsn_dma)
