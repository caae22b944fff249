# Equivalence of the APLIC AXI4 slave and its copy with the deliberate test bug of row m04 of
# the mutant table (the state machine's case on state_d instead of state_q), at the module's
# default configuration (tensor-array), as synthesized (SYNTHESIS defined: the simulation-only
# assertions are part of neither copy). eqy matches the registers of the two copies by name
# and proves every partition equal with the sat strategy; the same proof with a copy that drops
# ~crossed_q from beat_ok fails, so it can fail. The copy is written by mutant.py in the
# proof's work folder. dv/run_formal.sh copies the files named below into that folder and runs
# eqy there.
# file: ../../rtl/pkg/esk_pkg.sv
# file: ../../rtl/aplic/esk_aplic_axi.sv
# file: esk_aplic_axi_mut.txt
# file: mutant.py

[gold]
read_slang -I . --top esk_aplic_axi esk_pkg.sv esk_aplic_axi.sv
prep -top esk_aplic_axi

[gate]
exec -expect-return 0 -- python3 mutant.py esk_aplic_axi_mut.txt esk_aplic_axi_mutant.sv
read_slang -I . --top esk_aplic_axi_mutant esk_pkg.sv esk_aplic_axi_mutant.sv
prep -top esk_aplic_axi_mutant
rename esk_aplic_axi_mutant esk_aplic_axi

[strategy sat]
use sat
depth 1
