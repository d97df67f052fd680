# vox_scan_stall_guard: one step per clk_sys edge, tck_activity, instr_extest
# and tap_tlr free, threshold 8 to 12. trip: override source, release and
# the trip bound; trip_local: the same without the bound, with the no-trip
# bound in the local form the bound checker states; no_trip: activity changes at most threshold - 4 cycles
# apart (the requirement); no_trip_margin: at most threshold - 2 apart (the
# specification's margin, which a late synchronizer capture uses). The cover
# tasks show each assumption set leaves its bound's case reachable. Paths are
# relative to the repository root; the counts guard against a property left
# out.
[tasks]
trip gap0 proof
trip_local local proof
no_trip gap4 proof
no_trip_margin gap2 proof
trip_cover gap0 reach
no_trip_cover gap4 reach
no_trip_margin_cover gap2 reach

[options]
proof: mode prove
reach: mode cover
reach: depth 40

[engines]
proof: abc pdr
reach: smtbmc

[script]
read_slang vox_sync_bit.v vox_scan_stall_guard.v stall_guard_props.sv stall_guard_bind.sv --top vox_scan_stall_guard
prep -top vox_scan_stall_guard
gap0: select -assert-count 6 t:$check r:FLAVOR=assert %i
local: select -assert-count 5 t:$check r:FLAVOR=assert %i
gap4: select -assert-count 6 t:$check r:FLAVOR=assert %i
gap2: select -assert-count 6 t:$check r:FLAVOR=assert %i
select -assert-count 1 t:$check r:FLAVOR=cover %i

[file stall_guard_bind.sv]
gap0: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0)) u_props (.*);
local: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .LOCAL_NO_TRIP(1'b1)) u_props (.*);
gap4: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4)) u_props (.*);
gap2: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2)) u_props (.*);

[files]
rtl/vox_sync_bit.v
rtl/vox_scan_stall_guard.v
rtl/vox_scan_defs.vh
rtl/vox_defs.vh
formal/stall_guard_props.sv
