SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(abspath $(SYN_HOME)/..)

export PLATFORM = asap7
export WORK_HOME ?= $(REPO_HOME)/build/syn
export NUM_CORES ?= 3

BLOCK ?= ingress
export BLOCK

# Blocks are built at 8x8 sizes. MESH=4 builds the tile of the 4x4 build for the
# gate-level bench, in its own work directories.
MESH ?= 8

# block table
# Each block is laid out through its flat wrapper syn/flat/phk_<block>_flat.sv, at 8x8
# sizes, over the file lists named here and the package, interface and primitive lists.
LISTS_ingress = rtl/ingress/ingress.f
LISTS_csr = rtl/csr/csr.f
FILES_admit = rtl/admit/phk_admit.sv
FILES_ack_router = rtl/admit/phk_ack_router.sv
FILES_tile_stats = rtl/top/phk_tile_stats.sv
LISTS_router = rtl/router/router.f
LISTS_egress = rtl/egress/egress.f
LISTS_node = rtl/router/router.f rtl/admit/admit.f rtl/egress/egress.f \
             rtl/ingress/ingress.f
FILES_node = rtl/top/phk_tile_stats.sv rtl/top/phk_reset_guard.sv rtl/top/phk_node.sv
TOP_node = phk_node
PARAMS_node = MESH_X $(MESH) MESH_Y $(MESH)
LISTS_fabric = $(LISTS_node) rtl/csr/csr.f
FILES_fabric = $(FILES_node) rtl/top/phk_fabric.sv
TOP_fabric = phk_fabric
PARAMS_fabric = MESH_X $(MESH) MESH_Y $(MESH)

# Egress units with flat ports are their own top, with the sizes that phk_egress gives
# them in the 8x8 build.
EGRESS_UNITS = landing decide writer pages desc reader output grant
$(foreach unit,$(EGRESS_UNITS),$(eval LISTS_egress_$(unit) = rtl/egress/egress.f))
# The decide unit keeps a flow and number compare, a waiting flag and a promotion request per
# descriptor, and with all 128 it is past the 40,000 cells of a whole layout, so it is laid
# out with 64 descriptors.
PARAMS_egress_decide = NODES 64 DESCS 64
PARAMS_egress_grant = NODES 64
# The egress list does not hold the grant unit, so it is named here as well. The
# class queues are inside the reader and are laid out with it.
FILES_egress_grant = rtl/egress/phk_egress_grant.sv
TOP_egress_pages = phk_egress_pages
PARAMS_egress_desc = DESCS 128

# The router is laid out unit by unit, the allocators together because the switch
# allocator feeds its exclusions straight back into the vc allocator. The input and
# output units are one port of five, the output unit that of the east port.
ROUTER_UNITS = input alloc crossbar output
$(foreach unit,$(ROUTER_UNITS),$(eval LISTS_router_$(unit) = rtl/router/router.f))

LAYOUT_BLOCKS = ingress csr admit ack_router tile_stats router egress node fabric \
         $(addprefix egress_,$(EGRESS_UNITS)) $(addprefix router_,$(ROUTER_UNITS))
ifeq ($(filter $(BLOCK),$(LAYOUT_BLOCKS)),)
  $(error BLOCK must be one of $(LAYOUT_BLOCKS))
endif

# file lists
# A list holds one source path or one nested "-f list" per line, relative to the
# repository root. Checkers are left out because they only hold assertions and binds.
# The flow expands every variable when it records its settings, so read_file_list
# returns nothing for an empty argument instead of reading the repository root.
read_file_list = $(if $(1),$(foreach entry,$(shell sed -e 's:[[:space:]]*//.*::' \
  -e 's:^[[:space:]]*-f[[:space:]]\+:@:' $(REPO_HOME)/$(1)),$(if $(filter @%,$(entry)),\
  $(call read_file_list,$(entry:@%=%)),$(REPO_HOME)/$(entry))))
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))

BEHAVIOURAL_RAMS = $(REPO_HOME)/rtl/prim/phk_ram_1r1w.sv $(REPO_HOME)/rtl/prim/phk_ram_1p.sv
ASAP7_RAMS = $(SYN_HOME)/asap7/phk_ram_1r1w.sv \
             $(SYN_HOME)/asap7/phk_ram_1p.sv \
             $(SYN_HOME)/asap7/phk_ram_1p_macro.sv
COMMON_LISTS = rtl/pkg/pkg.f rtl/if/if.f rtl/prim/prim.f

export DESIGN_NAME = $(or $(TOP_$(BLOCK)),phk_$(BLOCK)_flat)
MESH_SUFFIX = $(if $(filter-out 8,$(MESH)),_$(MESH)x$(MESH))
export DESIGN_NICKNAME = $(BLOCK)$(MESH_SUFFIX)
export VERILOG_FILES = $(call unique,$(ASAP7_RAMS) \
  $(filter-out $(BEHAVIOURAL_RAMS) %_checker.sv,\
  $(foreach list,$(COMMON_LISTS) $(LISTS_$(BLOCK)),$(call read_file_list,$(list)))) \
  $(addprefix $(REPO_HOME)/,$(FILES_$(BLOCK))) \
  $(if $(TOP_$(BLOCK)),,$(SYN_HOME)/flat/phk_$(BLOCK)_flat.sv))
export VERILOG_TOP_PARAMS = $(PARAMS_$(BLOCK))
export SDC_FILE = $(SYN_HOME)/constraint.sdc

# The lint of a wrapper reads the same lists with the behavioural RAMs, because the
# macros behind the ASAP7 RAM wrappers have no models.
LINT_FILES = $(filter-out $(ASAP7_RAMS),$(VERILOG_FILES)) $(BEHAVIOURAL_RAMS)
top_param_flags = $(if $(1),-G$(word 1,$(1))=$(word 2,$(1)) \
  $(call top_param_flags,$(wordlist 3,$(words $(1)),$(1))))
LINT_PARAMS = $(call top_param_flags,$(VERILOG_TOP_PARAMS))

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE =

# The tile keeps every unit as its own module so that the synthesis report counts it
# alone. The names are those that the slang frontend gives each elaborated instance.
ifeq ($(BLOCK),node)
  export SYNTH_SLANG_ARGS = --best-effort-hierarchy
  UNIT_INSTANCES = ingress admit router egress ack_router stats
  UNIT_MODULES = phk_ingress phk_admit phk_router phk_egress phk_ack_router phk_tile_stats
  export SYNTH_KEEP_MODULES = $(join $(UNIT_MODULES),$(foreach unit,$(UNIT_INSTANCES),\
    $$phk_node.u_$(unit)))
  export TIMING_MODEL_CELL = phk_node
endif

# The fabric is synthesized with every tile as a black box, which leaves the register
# block and the logic between the tiles. The tiles are synthesized as BLOCK=node, and
# the fabric is timed with the liberty model of the tile that the node run writes.
ifeq ($(BLOCK),fabric)
  export SYNTH_BLACKBOXES = phk_node
  export SYNTH_CANONICALIZE_TCL = $(SYN_HOME)/blackbox.tcl
  export BLACKBOX_MODEL_DIR = $(WORK_HOME)/results/$(PLATFORM)/node$(MESH_SUFFIX)/base
endif

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ram macros
RAM_MACROS = fakeregfile_32x46 \
             fakeregfile_64x64 \
             fakeregfile_128x64 \
             fakeram7_64x21 \
             fakeram7_64x25 \
             fakeram7_64x28 \
             fakeram7_64x256 \
             fakeram7_128x64 \
             fakeram7_256x32 \
             fakeram7_256x34 \
             fakeram7_256x256 \
             fakeram7_2048x39

export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan and placement
# The register block has a counter read and an error report port from every tile,
# 4,786 pins, so its core is sized for the pins rather than the cells. At 20 % the
# die edge holds only 3,896 pin positions.
UTILIZATION_csr = 12

# The admission unit's first layout at 40 % left 3,292 routing violations after the
# first repair pass of detailed routing, so it gets a larger core for its wires.
UTILIZATION_admit = 30

# The pages unit is a 256-entry next-page table in flops behind two 256-to-1 read
# muxes. At 40 % its first detailed routing pass left over 7,600 violations in the
# mux trees, so it gets a larger core and a lower placement density.
UTILIZATION_egress_pages = 25
# At 30 % the admission unit still stopped in detailed routing, so it takes the lower
# placement density too.
ifeq ($(filter $(BLOCK),egress_pages admit),$(BLOCK))
  export PLACE_DENSITY = 0.40
endif

# The crossbar wrapper has five 396-bit flit inputs and five outputs, 3,982 pins, over
# 1,257 um2 of muxes at the last synthesis. Its pins go on M4 to M7, which holds them on a die at about
# 22 % utilization. With pins on M4 and M5 alone the die would need about three times
# the area, and an earlier crossbar at 4 % ran out of memory in detailed routing.
ifeq ($(BLOCK),router_crossbar)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 80 80
  export CORE_AREA = 2 2 78 78
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
  # Every output bit is a mux behind an input pin, and the first layout left one such
  # wire 1 ps short of hold at BC, so hold repair aims 10 ps above zero here.
  export HOLD_SLACK_MARGIN = 10
else
  export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(BLOCK)),40)
endif
export CORE_MARGIN ?= 2

# The third admission unit layout, at the lower placement density, routed every net and
# met setup but left one path 2 ps short of hold at BC, so hold repair aims 10 ps above
# zero here too.
ifeq ($(BLOCK),admit)
  export HOLD_SLACK_MARGIN = 10
endif

# The first input unit layout left a flit input wired into a buffer macro data pin
# 2 ps short of hold at BC, so hold repair aims 10 ps above zero here too.
ifeq ($(BLOCK),router_input)
  export HOLD_SLACK_MARGIN = 10
endif

# The second writer layout and the third decide layout each missed BC hold by 2 ps. The
# payload wires that ran straight through these units now stay in phk_egress, but both
# keep inputs that reach an output through one cell (popped_error to progress_error and
# arrival_vc to admit_vc at synthesis), so hold repair aims 10 ps above zero.
ifneq ($(filter $(BLOCK),egress_decide egress_writer),)
  export HOLD_SLACK_MARGIN = 10
endif

# The first allocator layout missed WC setup by 27 ps after detailed routing on a
# switch allocator path that global routing had left at -5 ps, so timing repair aims
# 40 ps above zero here to cover the loss to detailed routing.
ifeq ($(BLOCK),router_alloc)
  export SETUP_SLACK_MARGIN = 40
endif
export PLACE_DENSITY ?= 0.60
