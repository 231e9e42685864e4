# Row M72 against the unmodified ingest unit, both at the full-size build
#
# M72 resets pkt_leak_reg to one. The register is read only while beat_reg is
# not zero, and beat_reg leaves zero only on a first beat, which also loads
# pkt_leak_reg, so the reset value is never seen. That argument spans cycles,
# so pkt_leak_reg and beat_reg are left unmatched and the partitions that
# hold them are proved by PDR from reset. Every other port and register is
# matched.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/ingest/kuf_ingest.v
prep -top kuf_ingest
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/ingest/kuf_ingest.v
prep -top kuf_ingest
opt_clean

[match *]
nodefault
gold-nomatch pkt_leak_reg
gold-nomatch beat_reg
gold-match clk,rst_n,s_axis_*,fmt_*,pend_*,epoch_*,packet_start,ingest_epoch_use,bw_*
gold-match rnd_*,leak_round,eor_mark_*,rel_*,drop_*
gold-match *_reg

[strategy pdr]
use sby
engine abc pdr
