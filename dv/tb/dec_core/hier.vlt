`verilator_config
// The eight VN units and operand gathers are compiled once and shared by their
// instances (hierarchical verilation).
hier_block -module "spb_vn_unit"
hier_block -module "spb_operand_gather"
