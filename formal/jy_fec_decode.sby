# The properties are combinational, so depth 1 is a complete proof. The decode task takes two
# lemmas: encoded, proved by its own task, and the split of the received word's residue, which
# follows from the linear remainder steps that the two linear tasks prove.
[tasks]
encoded
linear16
linear14
decode

[options]
mode prove
encoded: depth 1
decode: depth 1

[engines]
encoded: smtbmc yices
decode: smtbmc yices
linear16: abc pdr
linear14: abc pdr

[script]
encoded: read_slang -D SYNTHESIS -D FORMAL -D FEC_ENCODED -I . --top jy_fec_decode_formal jy_pkg.sv jy_gf_pkg.sv jy_fec_rem.sv jy_fec_locate.sv jy_fec_decode_props.sv jy_fec_decode_formal.sv
decode: read_slang -D SYNTHESIS -D FORMAL -I . --top jy_fec_decode_formal jy_pkg.sv jy_gf_pkg.sv jy_fec_rem.sv jy_fec_locate.sv jy_fec_decode_props.sv jy_fec_decode_formal.sv
linear16: read_slang -D SYNTHESIS -D FORMAL -I . -G Symbols=16 --top jy_fec_rem_formal jy_fec_rem.sv jy_fec_rem_formal.sv
linear14: read_slang -D SYNTHESIS -D FORMAL -I . -G Symbols=14 --top jy_fec_rem_formal jy_fec_rem.sv jy_fec_rem_formal.sv
encoded: prep -top jy_fec_decode_formal
decode: prep -top jy_fec_decode_formal
linear16: prep -top jy_fec_rem_formal
linear14: prep -top jy_fec_rem_formal

[files]
../rtl/pkg/jy_pkg.sv
../rtl/link/jy_gf_pkg.sv
../rtl/link/jy_fec_rem.sv
../rtl/link/jy_fec_locate.sv
jy_fec_decode_props.sv
jy_fec_decode_formal.sv
jy_fec_rem_formal.sv
