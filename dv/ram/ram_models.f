dv/ram/kh_ram_sim_pkg.sv
dv/ram/kh_ram_storage_if.sv
dv/ram/kh_fakeram_model.sv
dv/ram/kh_fakeram_shells.sv
