# Isolation proof of one-way mode. run_iso.py fills in the fields between at signs.

[tasks]
host
secure

[options]
mode @MODE@
depth @DEPTH@
@SKIP@
multiclock off

[engines]
@ENGINE@

[script]
host: read_slang @DEFINES@ -I @ROOT@/rtl --top ipn_iso_harness -G SENDER=0 @PARAMS@ @FILES@
secure: read_slang @DEFINES@ -I @ROOT@/rtl --top ipn_iso_harness -G SENDER=1 @PARAMS@ @FILES@
prep -top ipn_iso_harness
flatten
setundef -undriven -zero -init -params
opt_clean
