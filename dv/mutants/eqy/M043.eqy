# M043: reset value of orphan_reg in the tracker's piece table
# No active row of ipn_piece_table.v can serve as the control, so the refutation stands alone.

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_piece_table
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The orphan flags are seen only through what reads them.
[match ipn_piece_table]
gold-nomatch orphan_reg
gate-nomatch orphan_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
