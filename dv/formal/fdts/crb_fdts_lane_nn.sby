[tasks]
w4
w6

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
w4: read_slang -I . -G SAMPLE_W=4 --top crb_fdts_lane_nn crb_fdts_lane.v crb_fdts_ctx_offset.v crb_fdts_nearest.sv crb_fdts_lane_nn.sv
w6: read_slang -I . -G SAMPLE_W=6 --top crb_fdts_lane_nn crb_fdts_lane.v crb_fdts_ctx_offset.v crb_fdts_nearest.sv crb_fdts_lane_nn.sv
prep -top crb_fdts_lane_nn

[files]
rtl/include/crb_defs.vh
rtl/crb_fdts_lane.v
rtl/crb_fdts_ctx_offset.v
dv/formal/fdts/crb_fdts_nearest.sv
dv/formal/fdts/crb_fdts_lane_nn.sv
fdts_table.vh ${FDTS_FORMAL_TABLE}
