yosys rename $::env(DESIGN_NAME) $::env(HBD_MASTER)
