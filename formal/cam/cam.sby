# Hazard CAM at 4 read, 3 write and 2 RMW tags, a 2-bit line index and 11 entries.
#
# These are bounded checks and not proofs. With abc pdr in prove mode and the entries cut to 6,
# grant, order, held and bound had reached frames 7, 5, 6 and 7 after 11 minutes, and the CAM's
# own invariants frame 12 after 10 minutes, without closing. At 2 read, 1 write and 1 RMW tag,
# a 1-bit line index and 4 entries, order and bound reached frame 8 in 15 minutes. k-induction needs
# invariants over the wait lists, which are not written yet. The depths below are the ones bmc3
# reaches in seconds; one frame more costs about five times as much.

[tasks]
grant
drop
order
held
bound
internal

[options]
mode bmc
grant: depth 10
drop: depth 10
order: depth 8
held: depth 8
bound: depth 10
internal: depth 8

[engines]
abc bmc3

[script]
grant: read_slang -D FORMAL -D SYNTHESIS -D CHECK_GRANT --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam.sv ime_hazard_cam_check.sv ime_hazard_cam_proof.sv
drop: read_slang -D FORMAL -D SYNTHESIS -D CHECK_DROP --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam.sv ime_hazard_cam_check.sv ime_hazard_cam_proof.sv
order: read_slang -D FORMAL -D SYNTHESIS -D CHECK_ORDER --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam.sv ime_hazard_cam_check.sv ime_hazard_cam_proof.sv
held: read_slang -D FORMAL -D SYNTHESIS -D CHECK_HELD --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam.sv ime_hazard_cam_check.sv ime_hazard_cam_proof.sv
bound: read_slang -D FORMAL -D SYNTHESIS -D CHECK_BOUND --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam.sv ime_hazard_cam_check.sv ime_hazard_cam_proof.sv
internal: read_slang -D FORMAL -D SYNTHESIS --top ime_hazard_cam_proof ime_pkg.sv ime_pick_first.sv ime_hazard_cam_array.sv ime_hazard_cam_spare.sv ime_hazard_cam_tags.sv ime_hazard_cam_wake.sv ime_hazard_cam.sv ime_hazard_cam_check.sv ime_hazard_cam_proof.sv
~internal: chformal -assert -remove a:src=*ime_hazard_cam_[awst]*.sv* a:src=*ime_hazard_cam.sv*
prep -top ime_hazard_cam_proof

[files]
rtl/ime_pkg.sv
rtl/ime_pick_first.sv
rtl/ime_hazard_cam_array.sv
rtl/ime_hazard_cam_spare.sv
rtl/ime_hazard_cam_tags.sv
rtl/ime_hazard_cam_wake.sv
rtl/ime_hazard_cam.sv
formal/cam/ime_hazard_cam_check.sv
formal/cam/ime_hazard_cam_proof.sv
