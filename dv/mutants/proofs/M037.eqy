[gold]
read_verilog -I @GOLD@/rtl/include @GOLD@/rtl/crb_frc_fault_span.v
prep -top crb_frc_fault_span
memory_map

[gate]
read_verilog -I @GATE@/rtl/include @GATE@/rtl/crb_frc_fault_span.v
prep -top crb_frc_fault_span
memory_map

[strategy sat]
use sat
depth 5
