# M059: reset value of entering_reg in the commit sequencer
# control M047 ipn_commit_seq.seg_done_reg

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_commit_seq
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The entry flag differs until the first COMMIT write, and with it the flip condition and
# its register. They are read only in states that a commit reaches, so the state register
# stays inside the partitions that read them.
[match ipn_commit_seq]
gold-nomatch entering_reg
gate-nomatch entering_reg
gold-nomatch flip_ready
gate-nomatch flip_ready
gold-nomatch flip_ready_reg
gate-nomatch flip_ready_reg
gold-nomatch state_reg
gate-nomatch state_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
