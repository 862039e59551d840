`verilator_config
// Simulation builds compile each of these units once and link one copy of its
// model to every instance: the eight forward-backward units and the eight
// variable node units would otherwise be generated per instance.
hier_block -module "spb_fb_unit"
hier_block -module "spb_vn_unit"
hier_block -module "spb_operand_gather"
hier_block -module "spb_decision"
