`verilator_config

// widths and flags of the package are shared with units that later work adds
lint_off -rule UNUSEDPARAM -file "*rtl/common/kc_pkg.sv"

// the bucket function takes the whole mixed hash and uses its low bits only
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kc_pkg.sv" -match "*'mixed'*"

// maintenance raw and fix data, the winning l1 index and the acl lookup fix flags have no user yet (audit, hit
// bits); the acl wrapper counts the fix flags itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*tmem_upd_*_mnt_rfix*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*tmem_upd_*_mnt_rraw*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*l1_lpm_idx_s9*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*tmem_acl_lkp_fix_s9*"

// the encoder and decoder each keep their own copy of the position map, and a 16-slot bank instantiates both
lint_off -rule VARHIDDEN -file "*rtl/common/kc_secded_enc.sv" -match "*data_position*"

// the default length in pivots and L1 versions is the update engine's bookkeeping; lookups ignore it
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpm/kc_lpm_lkp.sv" -match "*'l1_lpm_ver_s9'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lpm/kc_lpm_lkp.sv" -match "*'pivot'*"
