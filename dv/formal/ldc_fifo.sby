[tasks]
gray
order
shown
room
bridge
bridge_warm
cover

[options]
multiclock on
gray: mode prove
order: mode prove
shown: mode prove
room: mode prove
bridge: mode prove
bridge_warm: mode prove
cover: mode cover
cover: depth 48

[engines]
gray: abc pdr
order: abc pdr
shown: abc pdr
room: abc pdr
bridge: abc pdr
bridge_warm: abc pdr
cover: smtbmc yices

[script]
gray: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal -G CHECKS=1
order: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal -G CHECKS=2
shown: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal -G CHECKS=4
room: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal -G CHECKS=8
bridge: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal -G BRIDGE=1
bridge_warm: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal -G BRIDGE=1 -G POWER_UP_CYCLES=8
cover: read_slang atw_sync.v atw_ldc_reset_bridge.v atw_ldc_async_fifo.v atw_ldc_async_fifo_formal.sv --top atw_ldc_async_fifo_formal
prep -top atw_ldc_async_fifo_formal
memory_map
opt -fast

[files]
rtl/atw_sync.v
rtl/atw_ldc_reset_bridge.v
rtl/atw_ldc_async_fifo.v
dv/formal/atw_ldc_async_fifo_formal.sv
