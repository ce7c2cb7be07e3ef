# ============================================================================
# M60.eqy : equivalence of fault M60 with the unchanged ms_rot_issue
# ============================================================================
# The faulty reset value of the run bit lasts one cycle after reset, and no
# issue can be open in that cycle, because a tile is taken at the earliest
# in the cycle after it.

[gold]
read_verilog -Igold/rtl/include gold/rtl/ms_rot_issue.v
prep -top ms_rot_issue

[gate]
read_verilog -Igate/rtl/include gate/rtl/ms_rot_issue.v
prep -top ms_rot_issue

[strategy sat]
use sat
depth 5
