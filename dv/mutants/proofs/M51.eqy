# Row M51 against the unmodified register block, both inside kuf_csr_open_contract
#
# M51 changes epoch_next only while every entry is in use, and then only the
# contract's two rules hide it: ingest pulses epoch_open only while
# epoch_free is high (a_open_pending of the register checker), and epoch_next
# names an entry only while one is free. The wrapper holds epoch_open low and
# epoch_next at zero while no entry is free, the same for both copies, so the
# proof holds for every input sequence that keeps the first rule. Every port
# and register is matched, which leaves each partition combinational.
#
# A matched port is also a cut, so a partition that reads epoch_free would
# see it free of epoch_in_use. The partitions that read epoch_next are
# therefore merged with the one of epoch_free.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/csr/kuf_csr.v gold/dv/mutants/proofs/M51_contract.v
prep -top kuf_csr_open_contract
flatten
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/csr/kuf_csr.v gold/dv/mutants/proofs/M51_contract.v
prep -top kuf_csr_open_contract
flatten
opt_clean

[match *]
nodefault
gold-match clk,rst_n,s_axil_*,irq,fmt_*,pend_*,epoch_*,packet_start,newest_window,round_period,stagger_k
gold-match busy,drop_overflow,drop_framing,stat_*,leak_round,observables,frame_rd_*
gold-match *_reg

[partition *]
merge epoch_free,epoch_next,u_csr.epoch_reg,u_csr.epoch_table_reg,u_csr.weight_table_reg

[strategy induction]
use sby
engine smtbmc yices
depth 2
