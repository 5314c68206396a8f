# Wire values of every layout step, in place of the platform's setRC.tcl
source $::env(PLATFORM_DIR)/setRC.tcl

# Estimates from the extraction rules
# Without the rules the router estimates from the wire values above alone, so
# clock tree synthesis, the repairs on global routes and sign-off each time a
# different tree. -flow keeps the rules when a step sources setRC.tcl again.
set_extraction_rules_file -flow $::env(RCX_RULES)
