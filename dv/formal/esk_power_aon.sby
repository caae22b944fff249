# Proof of the Q-channel device rules of esk_power_aon (AMBA Low Power Interface Specification,
# chapter "Q-Channel") and of its bounded response, against the models of its environment in
# the harness; the cover task shows every state and both ways back to Q_RUN reached, and a
# fabric reset in Q_STOPPED.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top esk_power_aon_fv esk_pkg.sv esk_power_aon.sv esk_power_aon_fv.sv
prep -top esk_power_aon_fv

[files]
../../rtl/pkg/esk_pkg.sv
../../rtl/power/esk_power_aon.sv
esk_power_aon_fv.sv
