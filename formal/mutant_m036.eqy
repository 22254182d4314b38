# =============================================================================
# mutant_m036.eqy  Equivalence of pag_dec and mutant m036
# =============================================================================
# Run by scripts/mutants.py in the mutant's copy, where rtl/ holds the mutant
# and gold_rtl/ the design. Mutant m036 resets ok_run_q to 1. The register is
# read only for lines 1 to 7, and the decoder's own line counter starts every
# block at line 0, so it is loaded before it is read. The line counter and
# the valid and line stages behind it are left unmatched, so that the
# partition of the block result holds them. Both sides start from the state
# that reset leaves.

[gold]
read_slang gold_rtl/pag_pkg.sv gold_rtl/dec/pag_dec_delay.sv gold_rtl/dec/pag_dec.sv --top pag_dec
prep -flatten -top pag_dec
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_dec

[gate]
read_slang rtl/pag_pkg.sv rtl/dec/pag_dec_delay.sv rtl/dec/pag_dec.sv --top pag_dec
prep -flatten -top pag_dec
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_dec

[match pag_dec]
gold-nomatch ok_run_q
gold-nomatch block_ok
gold-nomatch block_done
gold-nomatch seq_run_q
gold-nomatch seq_line_q
gold-nomatch seq_valid
gold-nomatch seq_line
gold-nomatch valid_s*
gold-nomatch line_s*
gold-nomatch rec_in
gold-nomatch u_rec.valid_i
gold-nomatch u_rec.data_i

# one partition per vector, not per bit
[collect pag_dec]
group dec_mode_*
group weight_d1*
group weight_s1*
group group_d2*
group group_s2*
group sum_d3*
group sum_s3*
group rec_d4*
group rec_s4*
group cur_s4*
group pix_*
group u_held.*
group u_rec.*
group held*
group rec_*
group latent_*
group result_latent_q*

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla

# Induction cannot relate the two copies of the unmatched line counter, whose
# difference a free weight bank can hide for any number of cycles, so the
# partitions that hold it fall back to an unbounded proof.
[strategy pdr]
use sby
engine abc pdr
