`verilator_config
// Verilate the repeated blocks of the P=64 builds once each, instead of
// once per instance inside one C++ model that takes too long to compile.
hier_block -module "zm_cdeq_fft"
hier_block -module "zm_cdeq_ifft"
