# M087: reset value of fetched_low_reg in the segment tables
# control M086 ipn_seg_tables.g_tables.g_side.0.u_shadow_low.wr_en

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_seg_tables
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The fetched flag is read only while a fetch is valid, and every fetch loads it, so the
# fetch flag, also under its names at the live tables' write enables, stays inside the
# partitions that read it.
[match ipn_seg_tables]
gold-nomatch g_tables.g_side\[0\].fetched_low_reg
gate-nomatch g_tables.g_side\[0\].fetched_low_reg
gold-nomatch g_tables.g_side\[1\].fetched_low_reg
gate-nomatch g_tables.g_side\[1\].fetched_low_reg
gold-nomatch g_tables.fetch_valid_reg
gate-nomatch g_tables.fetch_valid_reg
gold-nomatch g_tables.g_side\[0\].u_live.wr_en
gate-nomatch g_tables.g_side\[0\].u_live.wr_en
gold-nomatch g_tables.g_side\[1\].u_live.wr_en
gate-nomatch g_tables.g_side\[1\].u_live.wr_en

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
