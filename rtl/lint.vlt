`verilator_config

// widths and flags of the package are shared with units that later work adds
lint_off -rule UNUSEDPARAM -file "*rtl/common/kc_pkg.sv"

// the bucket function takes the whole mixed hash and uses its low bits only
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kc_pkg.sv" -match "*'mixed'*"

// lpm and acl keys, maintenance raw/fix data and the hit scan port feed units not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*keybld_lpm_key_s4*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*keybld_acl_key_s4*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*tmem_upd_em_mnt_rfix*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*tmem_upd_em_mnt_rraw*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kc_alpm.sv" -match "*hitmem_scan_*"
