[tasks]
prove
lemmas
bound
induct
cover

[options]
prove: mode bmc
prove: depth 30
lemmas: mode prove
bound: mode prove
induct: mode prove
induct: timeout 1800
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
lemmas: abc pdr
bound: abc pdr
induct: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang -I . -G PART=1 --top crb_frc_replay_proof crb_frc_seq.v crb_frc_buf.v crb_frc_buf_capt.v crb_frc_buf_read.v crb_frc_buf_seed.v crb_frc_buf_tail.v crb_frc_replay_proof.sv
cover: read_slang -I . -G PART=1 --top crb_frc_replay_proof crb_frc_seq.v crb_frc_buf.v crb_frc_buf_capt.v crb_frc_buf_read.v crb_frc_buf_seed.v crb_frc_buf_tail.v crb_frc_replay_proof.sv
induct: read_slang -I . -G PART=1 --top crb_frc_replay_proof crb_frc_seq.v crb_frc_buf.v crb_frc_buf_capt.v crb_frc_buf_read.v crb_frc_buf_seed.v crb_frc_buf_tail.v crb_frc_replay_proof.sv
lemmas: read_slang -I . -G PART=2 --top crb_frc_replay_proof crb_frc_seq.v crb_frc_buf.v crb_frc_buf_capt.v crb_frc_buf_read.v crb_frc_buf_seed.v crb_frc_buf_tail.v crb_frc_replay_proof.sv
bound: read_slang -I . -G PART=3 --top crb_frc_replay_proof crb_frc_seq.v crb_frc_buf.v crb_frc_buf_capt.v crb_frc_buf_read.v crb_frc_buf_seed.v crb_frc_buf_tail.v crb_frc_replay_proof.sv
prep -top crb_frc_replay_proof
# The AIGER model that pdr reads takes no undefined bits, and out-of-range
# array reads give some. Each becomes a free input in every clock, which
# only widens what the proof covers.
lemmas: flatten; memory_map; opt -fast; techmap; opt -fast; setundef -undriven -anyseq; setundef -anyseq
bound: flatten; memory_map; opt -fast; techmap; opt -fast; setundef -undriven -anyseq; setundef -anyseq
induct: flatten; memory_map; opt -fast; techmap; opt -fast; setundef -undriven -anyseq; setundef -anyseq

[files]
rtl/include/crb_defs.vh
rtl/include/crb_regmap.vh
rtl/crb_frc_seq.v
rtl/crb_frc_buf.v
rtl/crb_frc_buf_capt.v
rtl/crb_frc_buf_read.v
rtl/crb_frc_buf_seed.v
rtl/crb_frc_buf_tail.v
dv/formal/replay/crb_frc_replay_proof.sv
