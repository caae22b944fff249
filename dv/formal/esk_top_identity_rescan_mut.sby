# Equivalence of the top-identity engine's rescan issue and its copy with the deliberate test
# bug m10 of the mutant table, under the file bank's rule that every offered rescan read is
# taken (esk_top_identity_rescan_mut_fv.sv), as synthesized (SYNTHESIS defined: the
# simulation-only assertions are part of neither copy), at the bring-up configuration (the
# same module logic as at tensor-array, with 2 harts and 2 banks; at tensor-array, 32 harts and
# 8 banks, abc pdr had not finished after 10 minutes). The copy is written by mutant.py in the
# proof's work folder.

[options]
mode prove

[engines]
abc pdr

[script]
exec -expect-return 0 -- python3 mutant.py esk_top_identity_rescan_mut.txt esk_top_identity_rescan_mutant.sv
read_slang -D SYNTHESIS -I . --top esk_top_identity_rescan_mut_fv esk_pkg.sv esk_first_set.sv esk_rr_arb.sv esk_top_identity_rescan.sv esk_top_identity_rescan_mutant.sv esk_top_identity_rescan_mut_fv.sv
prep -top esk_top_identity_rescan_mut_fv

[files]
../../rtl/pkg/esk_pkg.sv
../../rtl/pkg/esk_typedef.svh
../../rtl/pkg/esk_cfg_default.svh
../../rtl/common/esk_first_set.sv
../../rtl/common/esk_rr_arb.sv
../../rtl/top_identity/esk_top_identity_rescan.sv
esk_top_identity_rescan_mut_fv.sv
esk_top_identity_rescan_mut.txt
mutant.py
