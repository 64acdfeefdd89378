rtl/sbuf/acg_sbuf_pkg.sv
rtl/sbuf/acg_sbuf_writer.sv
rtl/sbuf/acg_sbuf_bank_arb.sv
rtl/sbuf/acg_sbuf_align.sv
rtl/sbuf/acg_sbuf_prefetch.sv
rtl/sbuf/acg_sbuf_reader.sv
rtl/sbuf/acg_sbuf_regs.sv
rtl/sbuf/acg_sbuf.sv
rtl/sbuf/acg_sbuf_snap_tmap.sv
rtl/sbuf/acg_sbuf_snap_regs.sv
rtl/sbuf/acg_sbuf_snap_cmd.sv
rtl/sbuf/acg_sbuf_snap.sv
rtl/sbuf/acg_sbuf_spec.sv
