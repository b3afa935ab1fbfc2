# M063: reset value of alloc_late_reg in the posted queue
# control M062 ipn_posted_queue.retire_late_reg

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_posted_queue
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The late allocation flag differs in the first cycle, so it and the credits it selects
# are compared through the credit sum. The credits register must not become a cut point
# under any of its names, or its reset value of zero, which hides the flag's reset value,
# is lost to a free input. The overflow groups read it as overflow_credits.
[match ipn_posted_queue]
gold-nomatch alloc_late_reg
gate-nomatch alloc_late_reg
gold-nomatch alloc_late_credits_reg
gate-nomatch alloc_late_credits_reg
gold-nomatch u_overflow_groups.overflow_credits
gate-nomatch u_overflow_groups.overflow_credits

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
