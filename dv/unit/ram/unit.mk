# RAM wrapper tests

RAM_CHECKERS := dv/checkers/gsn_ram_sp_checker.sv dv/checkers/gsn_ram_1r1w_checker.sv \
  dv/checkers/gsn_binds.sv
RAM_SOURCES := -y $(MODELS) rtl/gsn_ram_sp.v rtl/gsn_ram_rowpick.v rtl/gsn_ram_1r1w.v $(RAM_CHECKERS) \
  dv/unit/ram/gsn_ram_sp_tester.sv dv/unit/ram/gsn_ram_1r1w_tester.sv dv/unit/ram/tb_gsn_ram.sv
RAM_PASS := tb_gsn_ram: PASS
RAM_COLLISION := read and write of address

TESTS += ram_behav ram_macros ram_behav_4state ram_macros_4state
TESTS += ram_collision ram_collision_4state

ram_behav:
	$(call verilator_build,$@,tb_gsn_ram,$(RAM_SOURCES))
	$(call verilator_run,$@)
	$(call expect_line,$(BUILD)/$@/run.log,$(RAM_PASS))

ram_macros:
	$(call verilator_build,$@,tb_gsn_ram,-DGSN_MACROS $(RAM_SOURCES))
	$(call verilator_run,$@)
	$(call expect_line,$(BUILD)/$@/run.log,$(RAM_PASS))

ram_behav_4state:
	$(call sim_run,$@,tb_gsn_ram,$(RAM_SOURCES))
	$(call expect_line,$(BUILD)/$@/run.log,$(RAM_PASS))

ram_macros_4state:
	$(call sim_run,$@,tb_gsn_ram,-DGSN_MACROS $(RAM_SOURCES))
	$(call expect_line,$(BUILD)/$@/run.log,$(RAM_PASS))

# The bound checker must stop a read and a write of one address.
ram_collision:
	$(call verilator_build,$@,tb_gsn_ram,$(RAM_SOURCES))
	if $(call verilator_run,$@,+collide_at=500); then echo "$@: the run passed" >&2; exit 1; fi
	$(call expect_line,$(BUILD)/$@/run.log,$(RAM_COLLISION))

ram_collision_4state:
	if $(call sim_run,$@,tb_gsn_ram,-DGSN_MACROS $(RAM_SOURCES),+collide_at=500); then echo "$@: the run passed" >&2; exit 1; fi
	$(call expect_line,$(BUILD)/$@/run.log,$(RAM_COLLISION))
