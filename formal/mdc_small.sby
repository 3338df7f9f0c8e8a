# package: MDC_SETS=2 MDC_SET_W=1 NUM_MSHR=4 MSHR_W=2 NUM_WB=2 WB_W=1 REPLAY_DEPTH=8 MDPF_MIN_FREE_MSHR=2

[tasks]
fill
reach

[options]
fill: mode bmc
fill: depth 14
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D MDC_FILL_ORDER --blackboxed-module wry_mdc_data --top wry_mdc_formal wry_pkg.sv wry_ram_1r1w.sv wry_ram_1p.sv wry_mdc_data.sv wry_mdc_wb.sv wry_mdc_miss.sv wry_mdc_walk.sv wry_mdc_update.sv wry_mdc_lookup.sv wry_mdc_resp.sv wry_mdc.sv wry_mdc_formal.sv
hierarchy -top wry_mdc_formal
cutpoint -blackbox
cutpoint wry_mdc_lookup/u_keys
chformal -assert -remove c:* c:*a_fill_one_install %d c:*a_fill_held_training %d
chformal -remove c:*c_wb_around_capture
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
