`verilator_config
// Coverage is counted on the RTL and the cover modules only
coverage_off -file "*dv/l2/*"
coverage_off -file "*dv/l2i/*"
// Module tb keeps its own class, so that its test sequences compile at -O0
// (cxx-opt-tb in tb.f), while the slice and the models compile at -O1
no_inline -module "tb"
no_inline -module "pbl_l2_slice"
no_inline -module "pbl_l2_axi_mem"
no_inline -module "pbl_l2i_ace_slave"
