`verilator_config

// Lane engines are instantiated eight or sixteen times; keeping them as
// separate classes keeps the generated model small enough to build quickly.
no_inline -module "spb_vn_unit"
no_inline -module "spb_vn_engine"
no_inline -module "spb_gf_perm"
no_inline -module "spb_decision"
no_inline -module "spb_syndrome"
no_inline -module "spb_operand_gather"
no_inline -module "spb_edge_fetch"
no_inline -module "spb_layer_issue"
no_inline -module "spb_layer_retire"
no_inline -module "spb_core_fifo"
no_inline -module "spb_gf_mul"
no_inline -module "spb_former_lane"
no_inline -module "spb_former_half_sort"
no_inline -module "spb_msg_mem"
no_inline -module "spb_ecn"
no_inline -module "spb_ecn_sorter"
no_inline -module "spb_fb_unit"
