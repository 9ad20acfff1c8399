rtl/pkg/sp_pkg.sv
rtl/if/sp_data_array_if.sv
-f rtl/lib.f
rtl/cache/sp_data_array.sv
formal/equiv/sp_data_array_flat.sv
