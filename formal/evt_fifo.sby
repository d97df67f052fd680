# vox_scan_evt_fifo and vox_async_fifo: multiclock model with tck and clk_sys
# as free inputs (any order and ratio of edges), rst_sys and the stream
# signals free. evt: the event FIFO as instanced (22 bits, 4 deep), pointer
# and record properties; order: the common FIFO at 4 deep and 1 bit wide,
# the tracked word read exactly once and in order. Paths are relative to the
# repository root; the counts guard against a property left out.
[tasks]
evt proof
order proof track
order_cover reach track

[options]
multiclock on
proof: mode prove
reach: mode cover
reach: depth 40

[engines]
proof: abc pdr
reach: smtbmc

[script]
evt: read_slang vox_sync_bit.v vox_reset_sync.v vox_regfile.v vox_async_fifo.v vox_scan_evt_fifo.v async_fifo_props.sv evt_fifo_props.sv fifo_bind.sv --top vox_scan_evt_fifo
track: read_slang vox_sync_bit.v vox_reset_sync.v vox_regfile.v vox_async_fifo.v async_fifo_props.sv fifo_bind.sv --top vox_async_fifo -G WIDTH=1 -G ADDR_WIDTH=2
evt: prep -top vox_scan_evt_fifo
track: prep -top vox_async_fifo
select -assert-count 7 t:$check r:FLAVOR=assert %i
evt: select -assert-count 1 t:$check r:FLAVOR=cover %i
track: select -assert-count 2 t:$check r:FLAVOR=cover %i

[file fifo_bind.sv]
evt: bind vox_scan_evt_fifo vox_scan_evt_fifo_props u_props (.*);
evt: bind vox_async_fifo vox_async_fifo_props #(.WIDTH(WIDTH), .ADDR_WIDTH(ADDR_WIDTH), .TRACK_WORD(1'b0)) u_props (.*);
track: bind vox_async_fifo vox_async_fifo_props #(.WIDTH(WIDTH), .ADDR_WIDTH(ADDR_WIDTH)) u_props (.*);

[files]
rtl/vox_sync_bit.v
rtl/vox_reset_sync.v
rtl/vox_regfile.v
rtl/vox_async_fifo.v
rtl/vox_scan_evt_fifo.v
rtl/vox_scan_defs.vh
rtl/vox_defs.vh
formal/async_fifo_props.sv
formal/evt_fifo_props.sv
