# ORFS configuration for the reference stages of the timing budget, with the
# front end and mapping settings of syn/config.mk
export PLATFORM = asap7
export DESIGN_NAME = $(BMJ_UNIT)
export DESIGN_NICKNAME = $(BMJ_UNIT)
export VERILOG_FILES = $(BMJ_ROOT)/syn/budget/$(BMJ_UNIT).sv
export SDC_FILE = $(BMJ_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 0
export CORE_UTILIZATION = 40
