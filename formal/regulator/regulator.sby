[tasks]
bucket
arbiter
quota

[options]
mode prove
quota: depth 4
bucket: depth 4

[engines]
bucket: smtbmc yices
arbiter: abc pdr
quota: smtbmc yices

[script]
read_slang -D FORMAL rtl/ime_pkg.sv rtl/ime_regulator.sv dv/bench/regulator/regulator_checker.sv dv/bench/regulator/regulator_bind.sv formal/regulator/harness.sv --top regulator_formal
prep -top regulator_formal
bucket: chformal -assert -remove c:*p_read_quota c:*p_read_reserve c:*p_write_quota c:*p_pool_size c:*h_* c:*p_credit_range c:*p_read_wait c:*p_write_wait c:*p_rekey_slots c:*p_rekey_tag c:*p_rekey_wait
bucket: cutpoint w:u_regulator.*_quota_ok_r w:u_regulator.*_tag_ok_r
arbiter: chformal -assert -remove c:*p_read_quota c:*p_read_reserve c:*p_write_quota c:*p_pool_size c:*h_* c:*b_* c:*p_grant_token c:*p_bucket_depth c:*p_window_cap c:*p_rekey_token c:*p_rekey_window c:*p_rekey_tag
arbiter: cutpoint w:u_regulator.*_quota_ok_r w:u_regulator.*_tag_ok_r w:u_regulator.token_ge*_r
quota: chformal -assert -remove c:*p_grant_token c:*p_bucket_depth c:*p_window_cap c:*b_* c:*p_credit_range c:*p_read_wait c:*p_write_wait c:*p_rekey_token c:*p_rekey_window c:*p_rekey_slots c:*p_rekey_wait
quota: cutpoint w:u_regulator.token_ge*_r

[files]
rtl/ime_pkg.sv rtl/ime_pkg.sv
rtl/ime_regulator.sv rtl/ime_regulator.sv
dv/bench/regulator/regulator_checker.sv dv/bench/regulator/regulator_checker.sv
dv/bench/regulator/regulator_bind.sv dv/bench/regulator/regulator_bind.sv
formal/regulator/harness.sv formal/regulator/harness.sv
