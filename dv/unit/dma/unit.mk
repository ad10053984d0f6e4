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

# Previous-map prefetch across frame seams at full width, read latency 400
DMA_SEAM_SOURCES := +incdir+rtl rtl/gsn_dma.v rtl/gsn_dma_read.v rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v \
  rtl/gsn_ram_1r1w.v rtl/gsn_cost_prefetch.v dv/checkers/gsn_ram_1r1w_checker.sv \
  dv/checkers/gsn_ram_sp_checker.sv dv/checkers/gsn_binds.sv $(DMA_HARNESS) dv/unit/dma/tb_gsn_dma_seam.sv

TESTS += dma_seam dma_seam_backpressure

dma_seam:
	$(call verilator_build,$@,tb_gsn_dma_seam,$(DMA_SEAM_SOURCES))
	$(call verilator_run,$@,+latency=400)
	$(call expect_line,$(BUILD)/$@/run.log,PASS tb_gsn_dma_seam)

dma_seam_backpressure:
	$(call verilator_build,$@,tb_gsn_dma_seam,$(DMA_SEAM_SOURCES))
	$(call verilator_run,$@,+latency=400 +ar_ready=75 +r_gaps=10)
	$(call expect_line,$(BUILD)/$@/run.log,PASS tb_gsn_dma_seam)
