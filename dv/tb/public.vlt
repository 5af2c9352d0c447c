`verilator_config

// Signals below the top module that the testbench reads or deposits. The builds make the top module
// and these public and nothing else, so Verilator keeps its optimizations. A test that reaches a
// signal missing here fails to find it.

// Auction context state, read by the top-level scheduling, age and fence checks
public_flat_rd -module "chx_auction" -var "ctx_snapshot_q"
public_flat_rd -module "chx_auction" -var "ctx_epsilon_q"
public_flat_rd -module "chx_auction" -var "ctx_scheduled_q"
public_flat_rd -module "chx_auction" -var "ctx_start_q"

// Auction prices, which the unit test also presets
public_flat_rw -module "chx_auction" -var "ctx_price_q"
public_flat_rw -module "chx_auction" -var "s1_price_q"

// Counter flops, loaded by the csr unit test to reach saturation
public_flat_rw -module "chx_csr_counters" -var "port_counter_q"
public_flat_rw -module "chx_csr_counters" -var "global_counter_q"
