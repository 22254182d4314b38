# =============================================================================
# mutant_m043.eqy  Equivalence of pag_enc and mutant m043
# =============================================================================
# Run by scripts/mutants.py in the mutant's copy, where rtl/ holds the mutant
# and gold_rtl/ the design. Mutant m043 resets hidden_error_q to 1. The
# register is read only with layer 2 pair 0, which is requested when the last
# line of layer 1 leaves stage 1. The register is loaded from that line two
# cycles later, at the same edge that pair 0 enters stage 1, so its reset
# value never reaches a port.
#
# The latent pair is cut into an input shared by both sides, which drops the
# arithmetic from the proof. This is sound because it does not lie in the
# fan-out of hidden_error_q, which each side asserts before the cut. The
# register, the last-line flag of layer 1 stage 1, the valid and line of
# stages 2 and 3, the layer 2 request, its copy that steps the unit a cycle
# later and its stage 1 are left unmatched, and the request port is amended
# into the partitions that read it, so that one partition holds them
# together. Both sides start from the state that reset leaves.

[gold]
read_slang gold_rtl/pag_pkg.sv gold_rtl/enc/pag_enc.sv --top pag_enc
prep -flatten -top pag_enc
select -assert-any w:hidden_error_q %co* w:pair_error_q %i
select -assert-none w:hidden_error_q %co* w:pair_latent_q %i
expose -input w:pair_latent_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_enc

[gate]
read_slang rtl/pag_pkg.sv rtl/enc/pag_enc.sv --top pag_enc
prep -flatten -top pag_enc
select -assert-any w:hidden_error_q %co* w:pair_error_q %i
select -assert-none w:hidden_error_q %co* w:pair_latent_q %i
expose -input w:pair_latent_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_enc

[match pag_enc]
gold-nomatch hidden_error_q
gold-nomatch block_done
gold-nomatch l1_last_s1
gold-nomatch l1_valid_s2
gold-nomatch l1_line_s2
gold-nomatch l1_valid_s3
gold-nomatch l1_line_s3
gold-nomatch l2_req_q*
gold-nomatch l2_load_q*
gold-nomatch l2_valid_s1
gold-nomatch l2_pair_s1
gold-nomatch l2_error_d2

[partition pag_enc]
amend enc_wstore_l2_req*

# one partition per vector, not per bit
[collect pag_enc]
group enc_dec_pair*
group l1_acc_*
group l1_shift_*
group l1_group_*
group l1_weight_*
group hidden_q*
group hidden_d*
group l2_group_*
group l2_sum_*
group l2_shift_*
group l2_weight_*
group pair_latent_*

[strategy pdr]
use sby
engine abc pdr
