`verilator_config

// zm_top nets for the bench, which reaches zm_top through its harness
public_flat_rw -module "zm_top" -var "*"
