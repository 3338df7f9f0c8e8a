# package: MDC_SETS=2 MDC_SET_W=1 NUM_MSHR=4 MSHR_W=2 NUM_WB=2 WB_W=1 REPLAY_DEPTH=8 MDPF_MIN_FREE_MSHR=2

[tasks]
admit
flight
reach

[options]
admit: mode prove
admit: depth 2
flight: mode bmc
flight: depth 11
reach: mode cover
reach: depth 16
reach: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D MDC_XLAT --blackboxed-module wry_mdc_data --top wry_mdc_formal wry_pkg.sv wry_ram_1r1w.sv wry_ram_1p.sv wry_mdc_data.sv wry_mdc_wb.sv wry_mdc_miss.sv wry_mdc_walk.sv wry_mdc_update.sv wry_mdc_lookup.sv wry_mdc_resp.sv wry_mdc.sv wry_mdc_formal.sv
hierarchy -top wry_mdc_formal
cutpoint -blackbox
chformal -assert -remove c:* c:*a_xlat_* %d
chformal -remove c:*c_wb_around_capture
admit: chformal -assert -remove c:*a_xlat_mdpf_not_in c:*a_xlat_row_free c:*a_xlat_done_taken c:*a_xlat_share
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
