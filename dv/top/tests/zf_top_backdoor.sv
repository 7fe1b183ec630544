// Back-door access to the RAM contents

// The testbench finds these arrays through the simulator's scope table and
// flips bits in them to plant errors, so the product RTL needs no switch.
`verilator_config
public_flat_rw -module "zf_sim_fakeram" -var "mem"
public_flat_rw -module "zf_sim_fakeregfile" -var "mem"
public_flat_rw -module "zf_ram_sp" -var "mem"
public_flat_rw -module "zf_ram_1r1w" -var "mem"
`verilog
