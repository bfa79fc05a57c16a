# ROUTED REPAIR
# Hold is repaired on the wires of the global route, and the extracted wires
# of the detailed route can take back more than the repair's margin (25.7 ps
# on the small micro-op cache's RAM write data). laypnr's repair_routed_timing
# repairs setup and hold once more on the extracted wires of the detailed
# route, and routes its changes, before the fillers go in. The route step
# drops the flow's hold margin, so synth.mk passes it as WH_ROUTED_HOLD_MARGIN.
log_cmd repair_routed_timing -hold_margin $::env(WH_ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules]
