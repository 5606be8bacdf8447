# vt_txq unit testbench (cocotb on Verilator)
REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../../..)
BUILD ?= $(REPO)/build

SIM ?= verilator
TOPLEVEL_LANG = verilog
SIM_BUILD = $(BUILD)/vt_txq
TOPLEVEL = tb_vt_txq
COCOTB_TEST_MODULES = vt_txq_tests
export PYTHONPATH := $(REPO)/dv/tests/unit/vt_txq:$(PYTHONPATH)

VERILOG_SOURCES = \
  $(REPO)/rtl/vt_pkg.sv \
  $(REPO)/rtl/vt_admit_if.sv \
  $(REPO)/rtl/vt_sched_if.sv \
  $(REPO)/rtl/vt_merge_if.sv \
  $(REPO)/rtl/vt_wcommit_if.sv \
  $(REPO)/rtl/vt_ram_1r1w.sv \
  $(REPO)/rtl/vt_txq_age.sv \
  $(REPO)/rtl/vt_txq_wdb.sv \
  $(REPO)/rtl/vt_txq.sv \
  $(REPO)/dv/checkers/vt_txq_chk.sv \
  $(REPO)/dv/tests/unit/vt_txq/tb_vt_txq.sv

COMPILE_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style
COMPILE_ARGS += -GRQ_DEPTH=8 -GWQ_DEPTH=4 -GNUM_RANKS=2
EXTRA_ARGS += --x-assign unique --x-initial unique
PLUSARGS += +verilator+rand+reset+2 +verilator+seed+1

include $(shell cocotb-config --makefiles)/Makefile.sim
