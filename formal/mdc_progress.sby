# package: MDC_SETS=2 MDC_SET_W=1 NUM_MSHR=4 MSHR_W=2 NUM_WB=2 WB_W=1 REPLAY_DEPTH=8 MDPF_MIN_FREE_MSHR=2

[tasks]
progress
once
held
cover

[options]
progress: mode bmc
progress: depth 20
once: mode bmc
once: depth 15
held: mode bmc
held: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MDC_PROGRESS --blackboxed-module wry_mdc_data --top wry_mdc_formal wry_pkg.sv wry_ram_1r1w.sv wry_ram_1p.sv wry_mdc_data.sv wry_mdc_wb.sv wry_mdc_miss.sv wry_mdc_walk.sv wry_mdc_update.sv wry_mdc_lookup.sv wry_mdc_resp.sv wry_mdc.sv wry_mdc_formal.sv
hierarchy -top wry_mdc_formal
cutpoint -blackbox
chformal -remove c:*c_wb_around_capture c:*f_mshr_one_per_row c:*f_wb_one_per_row c:*f_fill_not_behind_write c:*a_mshr_* c:*h_mshr_* c:*a_wb_* c:*h_wb_* c:*a_fill_* c:*h_fill_*
progress: chformal -remove c:*a_req_held c:*a_req_answered_once
once: chformal -remove c:*a_req_held c:*a_req_progress
held: chformal -remove c:*a_req_answered_once c:*a_req_progress
prep -top wry_mdc_formal

[files]
../rtl/wry_pkg.sv
../rtl/wry_assert.svh
../rtl/wry_ram_1r1w.sv
../rtl/wry_ram_1p.sv
../rtl/wry_mdc_data.sv
../rtl/wry_mdc_wb.sv
../rtl/wry_mdc_miss.sv
../rtl/wry_mdc_walk.sv
../rtl/wry_mdc_update.sv
../rtl/wry_mdc_lookup.sv
../rtl/wry_mdc_resp.sv
../rtl/wry_mdc.sv
wry_mdc_formal.sv
