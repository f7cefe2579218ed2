include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = phk_node_flat
export DESIGN_NICKNAME = node
export VERILOG_FILES = $(filter-out %/phk_fabric.sv,$(call block_sources,rtl/pkg/pkg.f rtl/if/if.f rtl/prim/prim.f \
  rtl/router/router.f rtl/admit/admit.f rtl/egress/egress.f rtl/ingress/ingress.f \
  rtl/top/top.f,$(SYN_HOME)/node/phk_node_flat.sv))
export SDC_FILE = $(SYN_HOME)/node/constraint.sdc

# Every unit keeps its own module so that the synthesis report counts it alone.
# The names are those that the slang frontend gives each elaborated instance.
export SYNTH_SLANG_ARGS = --best-effort-hierarchy
UNIT_INSTANCES = ingress admit router egress ack_router stats
UNIT_MODULES = phk_ingress phk_admit phk_router phk_egress phk_ack_router phk_tile_stats
export SYNTH_KEEP_MODULES = $(join $(UNIT_MODULES),$(foreach unit,$(UNIT_INSTANCES),\
  $$phk_node_flat.u_node.u_$(unit)))

export CORE_UTILIZATION = 40
