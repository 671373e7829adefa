# Valid words and bank marks from adc_data to the output register, N_LANES = 16
#
# The update decision of the level estimator is cut, and everything outside the cone of the
# properties is deleted, which leaves the flag pipeline, the reset synchronizers and the
# register block. The depth exceeds the longest path a flag crosses: OUT_LAT plus the
# neighbouring words that the FFE and the MLSE combine (12 + 3 with MLSE_EN = 0, 57 + 5
# with MLSE_EN = 1). The first output word needs the reset release and four words, so the
# cover runs deeper.

[tasks]
prove_dfe prove dfe
prove_mlse prove mlse
cover_dfe cover dfe

[options]
prove: mode prove
cover: mode cover
prove_dfe: depth 16
prove_mlse: depth 64
cover_dfe: depth 24

[engines]
smtbmc yices

[script]
dfe: read_slang --top jw_rxdsp_formal -G MLSE_EN=0 -F rtl/jw_rxdsp.f jw_rxdsp_formal.sv
mlse: read_slang --top jw_rxdsp_formal -G MLSE_EN=1 -F rtl/jw_rxdsp.f jw_rxdsp_formal.sv
select -assert-count 1 w:u_rxdsp.u_level_est.issue
cutpoint w:u_rxdsp.u_level_est.issue
select -assert-count 1 w:u_rxdsp.cdr_regs_restore
cutpoint w:u_rxdsp.cdr_regs_restore
delete t:* t:$check %ci* %d
prep -top jw_rxdsp_formal

[files]
rtl
dv/formal/jw_rxdsp_formal.sv
