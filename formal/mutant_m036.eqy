# =============================================================================
# mutant_m036.eqy  Equivalence of pag_dec and mutant m036
# =============================================================================
# Run by scripts/mutants.py in the mutant's copy, where rtl/ holds the mutant
# and gold_rtl/ the design. Mutant m036 resets ok_run_q to 1. The register is
# read only for lines 1 to 7, and the decoder's own layer 2 request counter
# starts every block at line 0, so it is loaded before it is read.
#
# Only ok_run_q and the block result read it. The pixel checks, the latent
# vector of the result and the data of the reconstructed line delay are cut
# into inputs shared by both sides, which drops the arithmetic from the
# proof. This is sound because none of them lies in the fan-out of ok_run_q,
# which each side asserts before the cut. The request counter, its copy that
# steps the unit a cycle later, and the valid and line stages are left
# unmatched, and the request port is amended into
# the partitions that read it, so that one partition holds them with the
# register. Both sides start from the state that reset leaves.

[gold]
read_slang gold_rtl/pag_pkg.sv gold_rtl/dec/pag_dec_delay.sv gold_rtl/dec/pag_dec.sv --top pag_dec
prep -flatten -top pag_dec
select -assert-any w:ok_run_q %co* w:result_ok_q %i
select -assert-none w:ok_run_q %co* w:pix_ok w:result_latent_q w:u_rec.data_q %u %u %i
expose -input w:pix_ok w:result_latent_q w:u_rec.data_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_dec

[gate]
read_slang rtl/pag_pkg.sv rtl/dec/pag_dec_delay.sv rtl/dec/pag_dec.sv --top pag_dec
prep -flatten -top pag_dec
select -assert-any w:ok_run_q %co* w:result_ok_q %i
select -assert-none w:ok_run_q %co* w:pix_ok w:result_latent_q w:u_rec.data_q %u %u %i
expose -input w:pix_ok w:result_latent_q w:u_rec.data_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_dec

[match pag_dec]
gold-nomatch ok_run_q
gold-nomatch block_*
gold-nomatch line_first
gold-nomatch valid_*
gold-nomatch line_*
gold-nomatch pair_p1
gold-nomatch first_p1
gold-nomatch last_p1
gold-nomatch request_*
gold-nomatch load_*
gold-nomatch hidden_load
gold-nomatch rec_in
gold-nomatch u_rec.valid_i
gold-nomatch u_rec.data_i

[partition pag_dec]
amend dec_wstore_l2_req*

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
