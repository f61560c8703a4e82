[tasks]
async_reset
sync_reset
short_reset_slow_dst
async_reset_slow_dst
cover_dst_reset cover
stopped_dst
cover_stopped_dst cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
~cover: abc orpos; pdr
cover: smtbmc yices

[script]
async_reset: read_slang -G SRC_ASYNC_RESET=1 -G SRC_MAX_PHASE=7 -G DST_MAX_PHASE=1 -G SRC_RESET_EDGES=1 -G LATENCY=100 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
sync_reset: read_slang -G SRC_ASYNC_RESET=0 -G SRC_MAX_PHASE=1 -G DST_MAX_PHASE=4 -G SRC_RESET_EDGES=4 -G LATENCY=100 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
short_reset_slow_dst: read_slang -G SRC_ASYNC_RESET=0 -G SRC_MAX_PHASE=1 -G DST_MAX_PHASE=4 -G SRC_RESET_EDGES=1 -G LATENCY=100 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
cover_dst_reset: read_slang -G SRC_ASYNC_RESET=1 -G SRC_MAX_PHASE=1 -G DST_MAX_PHASE=4 -G SRC_RESET_EDGES=1 -G LATENCY=100 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
stopped_dst: read_slang -G SRC_ASYNC_RESET=0 -G SRC_MAX_PHASE=1 -G DST_MAX_PHASE=4 -G SRC_RESET_EDGES=1 -G LATENCY=100 -G DST_CLOCK_STOPS=1 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
cover_stopped_dst: read_slang -G SRC_ASYNC_RESET=0 -G SRC_MAX_PHASE=1 -G DST_MAX_PHASE=4 -G SRC_RESET_EDGES=1 -G LATENCY=100 -G DST_CLOCK_STOPS=1 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
async_reset_slow_dst: read_slang -G SRC_ASYNC_RESET=1 -G SRC_MAX_PHASE=1 -G DST_MAX_PHASE=4 -G SRC_RESET_EDGES=1 -G LATENCY=100 wtn_sync.sv wtn_sync_handshake.sv wtn_fv_sync_handshake.sv --top wtn_fv_sync_handshake
prep -top wtn_fv_sync_handshake
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_sync.sv
../../rtl/wtn_sync_handshake.sv
wtn_fv_sync_handshake.sv
