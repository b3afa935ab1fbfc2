# M071: reset value of copy_epoch_reg in the segment tables
# control M086 ipn_seg_tables.g_tables.g_side.0.u_shadow_low.wr_en

# The live table's write address carries the epoch also in cycles without a write, and a
# black-box macro would compare that pin. The proof therefore runs at the formal target's
# table size, with every array in the behavioural RAM model, so the solver sees the rows.
[gold]
read_verilog -DIPN_SEGMENTS=4 -DIPN_SEGMENT_W=2 -DIPN_SEG_ADDR_W=3 -DIPN_RAM_FLOP_MAX_BITS=1000000000 -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -DIPN_SEGMENTS=4 -DIPN_SEGMENT_W=2 -DIPN_SEG_ADDR_W=3 -DIPN_RAM_FLOP_MAX_BITS=1000000000 -Igate/rtl gate/rtl/ipn_*.v

[script]
hierarchy -top ipn_seg_tables
proc
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The epoch is read only while a copy runs, and every copy loads it first, so the copy
# flags, under all their names, and the live tables' write addresses stay inside the
# partitions that read them.
[match ipn_seg_tables]
gold-nomatch g_tables.copy_epoch_reg
gate-nomatch g_tables.copy_epoch_reg
gold-nomatch g_tables.copy_active_reg
gate-nomatch g_tables.copy_active_reg
gold-nomatch g_tables.copy_fetch
gate-nomatch g_tables.copy_fetch
gold-nomatch g_tables.fetch_valid_reg
gate-nomatch g_tables.fetch_valid_reg
gold-nomatch g_tables.g_side\[0\].u_live.wr_en
gate-nomatch g_tables.g_side\[0\].u_live.wr_en
gold-nomatch g_tables.g_side\[1\].u_live.wr_en
gate-nomatch g_tables.g_side\[1\].u_live.wr_en
gold-nomatch g_tables.g_side\[0\].u_live.wr_addr
gate-nomatch g_tables.g_side\[0\].u_live.wr_addr
gold-nomatch g_tables.g_side\[1\].u_live.wr_addr
gate-nomatch g_tables.g_side\[1\].u_live.wr_addr

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
