# vox_scan_stall_guard: one step per clk_sys edge, tck_activity, instr_extest
# and tap_tlr free, a constant threshold. trip: override source, release and
# the trip bound; trip_local: the same without the bound, with the no-trip
# bound in the local form the bound checker states; no_trip: activity
# changes at most threshold - 4 cycles apart (the requirement);
# no_trip_margin: at most threshold - 2 apart (the specification's margin,
# which a late synchronizer capture uses). Thresholds: _t64 the minimum,
# _t800k the default, _legal any constant from 64 to 2^20 - 1; these prove
# the harness's invariants with the properties by k-induction at a depth
# that does not depend on the threshold. The unsuffixed tasks take 8 to 12
# with abc pdr and no invariants, an engine that finds its own. The cover
# tasks show each assumption set leaves its bound's case reachable. Paths
# are relative to the repository root; the counts guard against a property
# left out.
[tasks]
trip gap0 small pdr
trip_local local small pdr
no_trip gap4 small pdr
no_trip_margin gap2 small pdr
trip_t64 gap0 t64 ind
trip_local_t64 local t64 ind
no_trip_t64 gap4 t64 ind
no_trip_margin_t64 gap2 t64 ind
trip_t800k gap0 t800k ind
trip_local_t800k local t800k ind
no_trip_t800k gap4 t800k ind
no_trip_margin_t800k gap2 t800k ind
trip_legal gap0 legal ind
trip_local_legal local legal ind
no_trip_legal gap4 legal ind
no_trip_margin_legal gap2 legal ind
trip_cover gap0 small reach
no_trip_cover gap4 small reach
no_trip_margin_cover gap2 small reach
trip_cover_t64 gap0 t64 reach
no_trip_cover_t64 gap4 t64 reach
no_trip_margin_cover_t64 gap2 t64 reach

[options]
pdr: mode prove
ind: mode prove
ind: depth 6
reach:
mode cover
small: depth 40
t64: depth 72
--

[engines]
pdr: abc pdr
ind: smtbmc yices
reach: smtbmc

[script]
read_slang vox_sync_bit.v vox_scan_stall_guard.v stall_guard_props.sv stall_guard_bind.sv --top vox_scan_stall_guard
prep -top vox_scan_stall_guard
small:
gap0: select -assert-count 6 t:$check r:FLAVOR=assert %i
local: select -assert-count 5 t:$check r:FLAVOR=assert %i
gap4: select -assert-count 6 t:$check r:FLAVOR=assert %i
gap2: select -assert-count 6 t:$check r:FLAVOR=assert %i
--
~small:
gap0: select -assert-count 19 t:$check r:FLAVOR=assert %i
local: select -assert-count 18 t:$check r:FLAVOR=assert %i
gap4: select -assert-count 20 t:$check r:FLAVOR=assert %i
gap2: select -assert-count 20 t:$check r:FLAVOR=assert %i
--
select -assert-count 1 t:$check r:FLAVOR=cover %i

[file stall_guard_bind.sv]
trip: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_local: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .LOCAL_NO_TRIP(1'b1), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_margin: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_local_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .LOCAL_NO_TRIP(1'b1), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_margin_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_t800k: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .THRESHOLD_MIN(800000), .THRESHOLD_MAX(800000)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_local_t800k: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .LOCAL_NO_TRIP(1'b1), .THRESHOLD_MIN(800000), .THRESHOLD_MAX(800000)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_t800k: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4), .THRESHOLD_MIN(800000), .THRESHOLD_MAX(800000)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_margin_t800k: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2), .THRESHOLD_MIN(800000), .THRESHOLD_MAX(800000)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_legal: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .THRESHOLD_MIN(64), .THRESHOLD_MAX(20'hF_FFFF)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_local_legal: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .LOCAL_NO_TRIP(1'b1), .THRESHOLD_MIN(64), .THRESHOLD_MAX(20'hF_FFFF)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_legal: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4), .THRESHOLD_MIN(64), .THRESHOLD_MAX(20'hF_FFFF)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_margin_legal: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2), .THRESHOLD_MIN(64), .THRESHOLD_MAX(20'hF_FFFF)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_cover: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_cover: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_margin_cover: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2), .THRESHOLD_MIN(8), .THRESHOLD_MAX(12), .RUN_WIDTH(8), .INVARIANTS(1'b0)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
trip_cover_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(0), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_cover_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(4), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));
no_trip_margin_cover_t64: bind vox_scan_stall_guard vox_scan_stall_guard_props #(.NO_TRIP_GAP(2), .THRESHOLD_MIN(64), .THRESHOLD_MAX(64)) u_props (.*, .activity_stage1(u_sync_activity.sync_chain_reg[0]));

[files]
rtl/vox_sync_bit.v
rtl/vox_scan_stall_guard.v
rtl/vox_scan_defs.vh
rtl/vox_defs.vh
formal/stall_guard_props.sv
