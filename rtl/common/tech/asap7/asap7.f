rtl/common/tech/asap7/acg_asap7_pkg.sv
rtl/common/tech/asap7/acg_ram_asap7_rd.sv
rtl/common/tech/asap7/acg_ram_sp_asap7_tile.sv
rtl/common/tech/asap7/acg_ram_sp_asap7.sv
rtl/common/tech/asap7/acg_ram_1r1w_asap7_tile.sv
rtl/common/tech/asap7/acg_ram_1r1w_asap7.sv
