# =============================================================================
# mutant_m034.eqy  Equivalence of pag_enc and mutant m034
# =============================================================================
# Run by scripts/mutants.py in the mutant's copy, where rtl/ holds the mutant
# and gold_rtl/ the design. Mutant m034 resets bank_s3 to 1. The register is
# loaded with every valid_s2 and read only under valid_s3, so its reset value
# never reaches a port. The latent vector of the result is cut into an input
# shared by both sides, which drops the arithmetic from the proof. This is
# sound because it does not lie in the fan-out of bank_s3, which each side
# asserts before the cut. bank_s3, valid_s3 and block_done are left
# unmatched, so that one partition holds the register with the valid that
# guards it. Both sides start from the state that reset leaves.

[gold]
read_slang gold_rtl/pag_pkg.sv gold_rtl/enc/pag_enc.sv --top pag_enc
prep -top pag_enc
select -assert-any w:bank_s3 %co* w:set_bank_q %i
select -assert-none w:bank_s3 %co* w:set_latent_q %i
expose -input w:set_latent_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_enc

[gate]
read_slang rtl/pag_pkg.sv rtl/enc/pag_enc.sv --top pag_enc
prep -top pag_enc
select -assert-any w:bank_s3 %co* w:set_bank_q %i
select -assert-none w:bank_s3 %co* w:set_latent_q %i
expose -input w:set_latent_q
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w pag_enc

[match pag_enc]
gold-nomatch bank_s3
gold-nomatch valid_s3
gold-nomatch block_done

# one partition per vector, not per bit
[collect pag_enc]
group enc_dec_set*
group weight_d1*
group weight_s1*
group group_d2*
group group_s2*
group acc_d3*
group acc_s3*
group set_latent_d*
group set_latent_q*
group shift_s1*
group shift_s3*
group diff_s1*

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla

[strategy pdr]
use sby
engine abc pdr
