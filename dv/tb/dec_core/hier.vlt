`verilator_config
// The eight FB units, VN units and operand gathers are compiled once and
// shared by their instances (hierarchical verilation). The decision engine is
// not, because a testbench monitor is bound into it.
hier_block -module "spb_fb_unit"
hier_block -module "spb_vn_unit"
hier_block -module "spb_operand_gather"
