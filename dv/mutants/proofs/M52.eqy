# ============================================================================
# M52.eqy : equivalence of fault M52 with the unchanged ms_jobq_ring
# ============================================================================
# The faulty reset constant is two bits wider than the register, and the
# bits above the register's width are cut off on the assignment.

[gold]
read_verilog -Igold/rtl/include gold/rtl/ms_jobq_ring.v
prep -top ms_jobq_ring

[gate]
read_verilog -Igate/rtl/include gate/rtl/ms_jobq_ring.v
prep -top ms_jobq_ring

[strategy sat]
use sat
depth 5
