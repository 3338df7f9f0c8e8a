rtl/wry_pkg.sv
rtl/wry_rst_sync.sv
rtl/wry_clk_gate.sv
rtl/wry_ram_1p.sv
rtl/wry_ram_1r1w.sv
rtl/wry_evin.sv
rtl/wry_pctab.sv
rtl/wry_pctab_reqbuf.sv
rtl/wry_pctab_keys.sv
rtl/wry_pctab_req.sv
rtl/wry_keyflt.sv
rtl/wry_mdc_data.sv
rtl/wry_mdc_wb.sv
rtl/wry_mdc_miss.sv
rtl/wry_mdc_walk.sv
rtl/wry_mdc_lookup.sv
rtl/wry_mdc_resp.sv
rtl/wry_mdc_update.sv
rtl/wry_mdc.sv
rtl/wry_rowupd.sv
rtl/wry_mdmem.sv
rtl/wry_combine_merge.sv
rtl/wry_combine_cut.sv
rtl/wry_combine.sv
rtl/wry_rank_matrix.sv
rtl/wry_rank_place.sv
rtl/wry_rank.sv
rtl/wry_pfq_lbuf.sv
rtl/wry_pfq_recent.sv
rtl/wry_pfq_mdpf.sv
rtl/wry_pfq_xlat.sv
rtl/wry_pfq.sv
rtl/wry_thr.sv
rtl/wry_csr_pmu.sv
rtl/wry_csr.sv
rtl/wry_top.sv
