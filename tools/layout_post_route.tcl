# Router hook after detailed routing

# Repair hold and setup once more on extracted wires. The repair on global
# routes takes the clock tree at BC about 60 ps slower than the routed tree,
# which can leave paths short of hold once the wires are extracted, and the
# rerouting of the repair also clears the last shorts of the route.
repair_routed_timing -hold_margin 10 -more_rounds \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
