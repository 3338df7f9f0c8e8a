[tasks]
mshr
wb
fill
around
reach

[options]
mshr: mode prove
mshr: depth 2
wb: mode prove
wb: depth 2
fill: mode bmc
fill: depth 16
around: mode bmc
around: depth 20
reach: mode cover
reach: depth 20
reach: vcd off

[engines]
smtbmc bitwuzla

[script]
~wb: read_slang -D FORMAL -D SYNTHESIS --blackboxed-module wry_mdc_data --top wry_mdc_formal wry_pkg.sv wry_ram_1r1w.sv wry_ram_1p.sv wry_mdc_data.sv wry_mdc_wb.sv wry_mdc_miss.sv wry_mdc_walk.sv wry_mdc_update.sv wry_mdc_lookup.sv wry_mdc_resp.sv wry_mdc.sv wry_mdc_formal.sv
wb: read_slang -D FORMAL -D SYNTHESIS -D MDC_SAMPLED_OFF --blackboxed-module wry_mdc_data --top wry_mdc_formal wry_pkg.sv wry_ram_1r1w.sv wry_ram_1p.sv wry_mdc_data.sv wry_mdc_wb.sv wry_mdc_miss.sv wry_mdc_walk.sv wry_mdc_update.sv wry_mdc_lookup.sv wry_mdc_resp.sv wry_mdc.sv wry_mdc_formal.sv
hierarchy -top wry_mdc_formal
cutpoint -blackbox
cutpoint wry_mdc_lookup/u_keys
mshr: chformal -remove c:*h_mshr_wait_* c:*f_wb_one_per_row c:*f_fill_not_behind_write c:*a_wb_* c:*h_wb_* c:*a_fill_* c:*h_fill_*
fill: chformal -remove c:*h_mshr_free_count c:*h_mshr_wait_*
wb: chformal -remove c:*a_wb_around_* c:*f_mshr_one_per_row c:*f_fill_not_behind_write c:*a_mshr_* c:*h_mshr_* c:*a_fill_* c:*h_fill_*
around: chformal -remove c:*f_mshr_one_per_row c:*f_fill_not_behind_write c:*a_mshr_* c:*h_mshr_* c:*a_fill_* c:*h_fill_*
reach: chformal -remove -assert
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
