[tasks]
all
bound

[options]
all: mode prove
all: depth 1
bound: mode bmc
bound: depth 10

# The wait bound has no ranking invariant over the wake picks, so it stays a bounded check at the
# depth bmc3 reaches in seconds
[engines]
bound: abc bmc3
~bound: smtbmc bitwuzla

[script]
# The invariants are shared by every check, so one induction proves them all together
all: read_slang -D FORMAL -D SYNTHESIS -D CHECK_GRANT -D CHECK_DROP -D CHECK_ORDER -D CHECK_HELD --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam_fwd.sv ime_hazard_cam.sv ime_hazard_cam_check.sv hazard_cam_bind.sv ime_hazard_cam_inv.sv ime_hazard_cam_proof.sv
bound: read_slang -D FORMAL -D SYNTHESIS -D CHECK_BOUND --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam_fwd.sv ime_hazard_cam.sv ime_hazard_cam_check.sv hazard_cam_bind.sv ime_hazard_cam_inv.sv ime_hazard_cam_proof.sv
prep -top ime_hazard_cam_proof
bound: chformal -assert -remove c:* c:*wait_bound %d
# bitwuzla is far slower on the tag states as an array, so they are mapped to flip-flops. Every
# assert is then checked in the cycle of its expression, which makes depth 1 plain 1-induction.
~bound: memory_map
~bound: opt_clean
~bound: chformal -early

[files]
rtl/ime_pkg.sv
rtl/ime_pick_first.sv
rtl/ime_hazard_cam_array.sv
rtl/ime_hazard_cam_spare.sv
rtl/ime_hazard_cam_tags.sv
rtl/ime_hazard_cam_wake.sv
rtl/ime_hazard_cam_fwd.sv
rtl/ime_hazard_cam.sv
formal/cam/ime_hazard_cam_check.sv
dv/bench/hazard_cam/hazard_cam_bind.sv
formal/cam/ime_hazard_cam_inv.sv
formal/cam/ime_hazard_cam_proof.sv
