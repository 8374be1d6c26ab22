[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 30
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top crb_frc_replay_proof crb_frc_seq.v crb_frc_buf.v crb_frc_buf_capt.v crb_frc_buf_read.v crb_frc_replay_proof.sv
prep -top crb_frc_replay_proof

[files]
rtl/include/crb_defs.vh
rtl/include/crb_regmap.vh
rtl/crb_frc_seq.v
rtl/crb_frc_buf.v
rtl/crb_frc_buf_capt.v
rtl/crb_frc_buf_read.v
dv/formal/replay/crb_frc_replay_proof.sv
