`verilator_config

// the harness's backdoor (tb_backdoor.h) reads table-memory words and flips their bits for fault cases; this
// file is passed to the harness build only, so the shipped RTL is unchanged
public_flat_rw -module "kc_sram_sp" -var "mem"
