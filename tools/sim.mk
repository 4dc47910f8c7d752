# SIMULATOR
SIM_EXE ?= poppy

# The simulator loads cocotb through the VPI library that cocotb builds for Icarus.
SIM_VPI := $(shell cocotb-config --lib-name-path vpi icarus)

# Options for every cocotb run. The testbench make rules add SIM_OPTS_<test module>
# to the run of that module only.
SIM_OPTS ?=

# cocotb run: $(1) file list, $(2) top module, $(3) seed, $(4) options of the run, $(5) defines
sim_cocotb = $(SIM_EXE) sim --timescale 1ns/1ps -vpi $(SIM_VPI) -f $(1) --top $(2) --seed $(3) $(addprefix -D ,$(5)) $(SIM_OPTS) $(4)

# These modules start the router from a random two-state value in every flop.
SIM_OPTS_test_reset ?= --two-state=random:7 --two-state-module wwk_router
SIM_OPTS_test_stress ?= --two-state=random:11 --two-state-module wwk_router

# The EDAC controller's reset test starts from a random two-state value in every flop.
EDAC_SIM_OPTS_test_reset ?= --two-state=random:7 --two-state-module wwk_edac
