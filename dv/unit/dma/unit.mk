# gsn_dma: map write path, and the read side with map writes alongside

DMA_HARNESS := dv/checkers/gsn_axi_checker.sv dv/checkers/gsn_formal_dma_checker.sv \
  dv/unit/dma/gsn_dma_harness.sv
DMA_SOURCES := +incdir+rtl rtl/gsn_dma.v rtl/gsn_dma_read.v $(DMA_HARNESS) dv/unit/dma/tb_gsn_dma.sv
DMA_READ_SOURCES := +incdir+rtl rtl/gsn_dma.v rtl/gsn_dma_read.v $(DMA_HARNESS) dv/unit/dma/tb_gsn_dma_read.sv

TESTS += dma_write dma_read dma_read_4state

dma_write:
	$(call verilator_build,$@,tb_gsn_dma,$(DMA_SOURCES))
	$(call verilator_run,$@)
	$(call expect_line,$(BUILD)/$@/run.log,PASS tb_gsn_dma)

dma_read:
	$(call verilator_build,$@,tb_gsn_dma_read,$(DMA_READ_SOURCES))
	$(call verilator_run,$@)
	$(call expect_line,$(BUILD)/$@/run.log,PASS tb_gsn_dma_read)

dma_read_4state:
	$(call sim_run,$@,tb_gsn_dma_read,$(DMA_READ_SOURCES))
	$(call expect_line,$(BUILD)/$@/run.log,PASS tb_gsn_dma_read)
