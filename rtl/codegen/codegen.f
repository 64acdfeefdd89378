// Code generator. The context layouts it reads are in acg_pkg (rtl/common/common.f).
rtl/codegen/acg_codegen_pkg.sv
rtl/codegen/acg_code_lfsr_prep.sv
rtl/codegen/acg_code_lfsr_adv.sv
rtl/codegen/acg_code_lfsr_ffwd.sv
rtl/codegen/acg_code_lfsr.sv
rtl/codegen/acg_code_memrd.sv
rtl/codegen/acg_code_nco.sv
rtl/codegen/acg_code_ctx.sv
rtl/codegen/acg_code_comb.sv
rtl/codegen/acg_codegen.sv
rtl/codegen/acg_code_ram.sv
rtl/codegen/acg_code_feed.sv
