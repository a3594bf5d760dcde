# The release properties hold whatever the check finds, so the CRC residuals and the FEC residue
# are cut to free values, which keeps the proof off the XOR trees. The covers are reached in
# simulation only, since a trace to them needs a corrected flit whose CRC is good.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . --top jy_fec_rx_formal jy_pkg.sv jy_gf_pkg.sv jy_fec_crc64.sv jy_fec_rem.sv jy_fec_locate.sv jy_fec_rx.sv jy_fec_rx_props.sv jy_fec_rx_formal.sv
hierarchy -top jy_fec_rx_formal
cutpoint jy_fec_rx_formal/w:u_dut.g_codeword*.last_remainder jy_fec_rx_formal/w:u_dut.crc_good
cutpoint jy_fec_rx_formal/w:u_dut.crc_retry jy_fec_rx_formal/w:u_dut.fixed_residual
prep -top jy_fec_rx_formal

[files]
../rtl/common/jy_assert.svh
../rtl/pkg/jy_pkg.sv
../rtl/link/jy_gf_pkg.sv
../rtl/link/jy_fec_crc64.sv
../rtl/link/jy_fec_rem.sv
../rtl/link/jy_fec_locate.sv
../rtl/link/jy_fec_rx.sv
jy_fec_rx_props.sv
jy_fec_rx_formal.sv
