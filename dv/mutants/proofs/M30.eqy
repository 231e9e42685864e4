# Row M30 against the unmodified tile
#
# Both tiles are cut at every register and port except the stage 1 job
# registers (valid, source and kind). The partitions that read those hold both
# copies of them with the stage 0 logic that loads them, which is what shows
# that stage 1 never holds a scan of the IDLE phase. The merges leave three
# partitions, so only a few solver runs start.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/kuf_clock_gate.v gold/rtl/array/kuf_tile_select.v gold/rtl/array/kuf_tile_update.v gold/rtl/array/kuf_tile.v
prep -top kuf_tile
flatten
formalff -declockgate
opt_clean

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/kuf_clock_gate.v gate/rtl/array/kuf_tile_select.v gate/rtl/array/kuf_tile_update.v gate/rtl/array/kuf_tile.v
prep -top kuf_tile
flatten
formalff -declockgate
opt_clean

[match *]
nodefault
gold-nomatch r1_valid_reg,r1_source_reg,r1_kind_reg
gold-match clk,rst_n,scan_en,id_base,row_code,row_north,row_south,column_code,column_west,column_east
gold-match cfg_layers,cfg_commit_layers,cfg_final,cfg_time_edges,cfg_weights,cmd_valid,cmd_code
gold-match load_valid,load_layer,load_defect,load_erasure
gold-match acc_valid,acc_op,acc_layer,acc_row_north,acc_row_own,acc_row_south,acc_slot_west,acc_slot_own,acc_slot_east
gold-match min_mode,lo_req,lo_data,lo_ack,li_req,li_data,li_ack
gold-match resp_valid,resp_word,resp_down_full,resp_far_visited,resp_role_edge,resp_role_boundary
gold-match min_valid,min_layer,tok_valid,tok_root,tok_ready,cpl_active,cpl_odd
gold-match *_reg
gold-match write_word,layer_write

[partition *]
merge g_layer*
merge write_word,layer_write
merge /(?!g_layer|write_word|layer_write).*/

[strategy induction]
use sby
engine smtbmc yices
depth 3

# k-induction gives no answer on the layer write: from a start where the two
# copies of stage 1 hold different jobs on an out-of-range layer, no write
# tells them apart. PDR proves that partition.
[strategy pdr]
use sby
engine abc pdr
