# ============================================================================
# M34.eqy : equivalence of fault M34 with the unchanged ms_llr
# ============================================================================
# The submodules of ms_llr are the same in both designs, so they are read as
# black boxes and only the logic of ms_llr itself is compared.

[gold]
read_verilog -lib -Igold/rtl/include gold/rtl/ms_llr_metric.v gold/rtl/ms_llr_apri.v gold/rtl/ms_llr_min16.v gold/rtl/ms_llr_final.v gold/rtl/lib/ms_ram_1r1w.v
read_verilog -Igold/rtl/include gold/rtl/ms_llr.v
prep -top ms_llr

[gate]
read_verilog -lib -Igate/rtl/include gate/rtl/ms_llr_metric.v gate/rtl/ms_llr_apri.v gate/rtl/ms_llr_min16.v gate/rtl/ms_llr_final.v gate/rtl/lib/ms_ram_1r1w.v
read_verilog -Igate/rtl/include gate/rtl/ms_llr.v
prep -top ms_llr

# Joining the matched nets cuts the partitions from about 6,250 to about
# 1,200, and the CPU time of the proof from about 15 minutes to 6
[collect *]
join *

[strategy sat]
use sat
depth 5
