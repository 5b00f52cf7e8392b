`verilator_config

// Build one copy of the design for the eight members
hier_block -module "ym_chain_member"
