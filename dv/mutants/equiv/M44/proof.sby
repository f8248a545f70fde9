[tasks]
n8
n2

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
n8: read_slang -F files.f --top wk_il_setup_starts -G NumSiso=8
n2: read_slang -F files.f --top wk_il_setup_starts -G NumSiso=2
prep -top wk_il_setup_starts

[files]
files.f
