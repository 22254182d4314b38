# =============================================================================
# mutant_m045.eqy  Equivalence of pag_dec and mutant m045
# =============================================================================
# Run by scripts/mutants.py in the mutant's copy, where rtl/ holds the mutant
# and gold_rtl/ the design. Mutant m045 resets dec_error_l3 to 1. The register
# is loaded with every valid_l2 and read only under valid_l3, so its reset
# value never reaches a port.
#
# The pixel checks, the latent vector of the result and the data of the
# reconstructed line delay are cut into inputs shared by both sides, which
# drops the arithmetic from the proof. This is sound because none of them
# lies in the fan-out of dec_error_l3, which each side asserts before the
# cut. dec_error_l3 and valid_l3 are left unmatched, so that one partition
# holds the register with the valid that guards it. Both sides start from
# the state that reset leaves.

[gold]
read_slang gold_rtl/pag_pkg.sv gold_rtl/dec/pag_dec_delay.sv gold_rtl/dec/pag_dec.sv --top pag_dec
prep -flatten -top pag_dec
select -assert-any w:dec_error_l3 %co* w:result_dec_error_q %i
select -assert-none w:dec_error_l3 %co* w:pix_ok w:result_latent_q w:u_rec.data_q %u %u %i
expose -input w:pix_ok w:result_latent_q w:u_rec.data_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_dec

[gate]
read_slang rtl/pag_pkg.sv rtl/dec/pag_dec_delay.sv rtl/dec/pag_dec.sv --top pag_dec
prep -flatten -top pag_dec
select -assert-any w:dec_error_l3 %co* w:result_dec_error_q %i
select -assert-none w:dec_error_l3 %co* w:pix_ok w:result_latent_q w:u_rec.data_q %u %u %i
expose -input w:pix_ok w:result_latent_q w:u_rec.data_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_dec

[match pag_dec]
gold-nomatch dec_error_l3
gold-nomatch valid_l3

# one partition per vector, not per bit
[collect pag_dec]
group dec_mode_*
group acc_*
group shift_*
group latent_*
group hidden_*
group group_*
group sum_*
group rec_*
group cur_*
group bound_*
group pix_*
group u_held.*
group held*
group u_rec.*
group result_latent_q*

[strategy pdr]
use sby
engine abc pdr
