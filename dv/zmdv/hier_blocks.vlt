`verilator_config
// Blocks verilated once and shared by all their instances in the P=64 top
// level. Verilator 5.052 inlines a hierarchical block that has parameters
// again in the final run, so only blocks without parameters are listed.
hier_block -module "zm_sync_lane"
