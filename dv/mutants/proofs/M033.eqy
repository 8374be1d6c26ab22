[gold]
read_verilog -I @GOLD@/rtl/include @GOLD@/rtl/crb_itp.v
prep -top crb_itp
memory_map

[gate]
read_verilog -I @GATE@/rtl/include @GATE@/rtl/crb_itp.v
prep -top crb_itp
memory_map

[strategy sat]
use sat
depth 5
