# ============================================================================
# M65.eqy : equivalence of fault M65 with the unchanged ms_sqrd
# ============================================================================
# The faulty zero extension is wider, which widens the comparison and the
# subtraction on its right alike, and N of 1 to 15 less one never wraps at
# either width, so the last-step flag of the task word is unchanged. The
# submodules are the same in both designs and are read as black boxes.

[gold]
read_verilog -lib -Igold/rtl/include gold/rtl/ms_sqrd_input.v gold/rtl/ms_sqrd_array.v gold/rtl/ms_sqrd_pivot.v gold/rtl/ms_sqrd_output.v
read_verilog -Igold/rtl/include gold/rtl/ms_sqrd.v
prep -top ms_sqrd

[gate]
read_verilog -lib -Igate/rtl/include gate/rtl/ms_sqrd_input.v gate/rtl/ms_sqrd_array.v gate/rtl/ms_sqrd_pivot.v gate/rtl/ms_sqrd_output.v
read_verilog -Igate/rtl/include gate/rtl/ms_sqrd.v
prep -top ms_sqrd

[collect *]
join *

[strategy sat]
use sat
depth 5
