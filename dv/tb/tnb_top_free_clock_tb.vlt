`verilator_config

// cocotb reaches only the ports of the wrapper, so the bridge is built without public signals, which
// would keep Verilator from optimizing it
public_flat_rw -module "tnb_top_free_clock_tb" -var "*"
