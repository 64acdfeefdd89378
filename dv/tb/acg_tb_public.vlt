`verilator_config
// VPI visibility for the cocotb testbenches, in place of --public-flat-rw on every variable.
// The environments read design nets below the testbench (hierarchy probes) and never write
// them: read-only visibility keeps the design's combinational logic out of the model's
// input-combinational evaluation, which writable visibility puts it in.
public_flat_rd -module "*" -var "*"
// cocotb drives the testbench module's own signals (clocks, resets, ports).
public_flat_rw -module "acg_*_tb" -var "*"
public_flat_rw -module "acg_tb_top" -var "*"
