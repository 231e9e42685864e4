# Row M70 against the unmodified ingest unit, both at the full-size build
#
# M70 sets the default of the row-3 image to ones. At the full-size build the
# MX field (bits 0 to 143) and the head of the MZ field (bits 144 to 255)
# cover every bit of the row, so the default is always overwritten. Every
# port and register is matched, which leaves each partition combinational.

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
gold-match clk,rst_n,s_axis_*,fmt_*,pend_*,epoch_*,packet_start,ingest_epoch_use,bw_*
gold-match rnd_*,leak_round,eor_mark_*,rel_*,drop_*
gold-match *_reg

[strategy induction]
use sby
engine smtbmc yices
depth 2
