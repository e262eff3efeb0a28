# ORFS configuration for one Bemidji-TOE unit, large build, ASAP7
#
# The unit is chosen by BMJ_UNIT (a module name such as bmj_ctx) and the
# repository root by BMJ_ROOT, both set by syn/synth.sh. Unit parameters keep
# their defaults, which are the large build. BMJ_PARAMS overrides some of
# them (pairs such as "N_CONN 1024") for a unit too large to run at full size.
export PLATFORM = asap7
export DESIGN_NAME = $(BMJ_UNIT)
export DESIGN_NICKNAME = $(BMJ_UNIT)

export VERILOG_FILES = $(addprefix $(BMJ_ROOT)/,$(shell grep -v '^-' $(BMJ_ROOT)/rtl/bmj_files.f))
export SDC_FILE = $(BMJ_ROOT)/syn/constraint.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D BMJ_RAM_MACROS
export VERILOG_TOP_PARAMS = $(BMJ_PARAMS)

# Two-port RAM tiles, see bmj_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform adder map is left out so that arithmetic goes through ABC
export ADDER_MAP_FILE =

# Floorplan and placement up to the resizer's repair, for buffered timing.
# Synthesis buffers are removed at the floorplan instead of repairing timing
# there, so the resizer after global placement is the only repair. Global
# placement is timing driven for every unit.
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN = 1
export GPL_ROUTABILITY_DRIVEN = 0

# The flow's own metrics reports are skipped, because syn/sta.tcl and
# syn/sta_placed.tcl give the figures, and on bmj_ctx the resizer's metrics
# report ran past the one-hour placement limit after its repair had ended.
export SKIP_REPORT_METRICS = 1

# Layout runs to the routed chip (syn/pnr.sh), where global placement also
# spreads cells against routing congestion
ifeq ($(BMJ_LAYOUT),1)
export GPL_ROUTABILITY_DRIVEN = 1
# Clock tree. The resizer's hold repair after the tree stopped at its buffer
# limit on bmj_rx_parse and bmj_dma, and syn/repair_hook.tcl lifts that limit
# for the repairs after the tree and after global routing. Macro clock pins
# are grouped at most two to a leaf buffer within 30 um: the default groups
# of four reached a 474 ps clock slew on bmj_rx_parse, and the macros'
# clock latencies spread from 262 to 792 ps.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 30
export PRE_CTS_TCL = $(BMJ_ROOT)/syn/repair_hook.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BMJ_ROOT)/syn/repair_hook.tcl
export BMJ_MAX_BUFFER_PERCENT = 100
export BMJ_DPL_DISPLACEMENT = 2000 400
# The flow repairs no timing after the detailed route, where bmj_exc lost
# 18.6 ps of fast-corner hold against global routing, so hold is repaired
# to 20 ps past the SDC's own margin.
export HOLD_SLACK_MARGIN = 20
# Wider channels between the macros carry their read data out: with 2 um
# halos the global route of bmj_rx_parse kept 178 to 304 overflows of the
# 64 frame buffer tiles' read data between macro rows after 20 iterations
export MACRO_PLACE_HALO = 4 4
endif

# Die size
ifeq ($(BMJ_UNIT),bmj_tx_compute)
# The transmit compute has 7,707 IO pins and 3,214 um2 of cells. The pin
# placer keeps two M4 or M5 tracks (96 nm) between pins, so the pins need
# about 740 um of edge against 367 um on a die sized from utilization. A
# 260 um square gives 1,040 um of edge.
export DIE_AREA = 0 0 260 260
export CORE_AREA = 2.16 2.16 257.84 257.84
else ifeq ($(BMJ_UNIT),bmj_rx_tcp)
# The receive compute has 10,184 IO pins, which need about 980 um of edge. A
# 280 um square gives 1,120 um.
export DIE_AREA = 0 0 280 280
export CORE_AREA = 2.16 2.16 277.84 277.84
else ifeq ($(BMJ_LAYOUT)$(BMJ_UNIT),1bmj_dma)
# The write requests of the four queues enter along one edge into the command
# arrays, and at 30% the global route kept overflows beside those pins
export CORE_UTILIZATION = 20
else ifeq ($(BMJ_LAYOUT),1)
# A layout leaves room for the hold buffers: at 40% the detailed placement
# after the hold repair found no site for some of the 13,073 buffers of
# bmj_rx_parse (DPL-0036)
export CORE_UTILIZATION = 30
else
export CORE_UTILIZATION = 40
endif
