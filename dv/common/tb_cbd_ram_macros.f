+define+CBD_ASAP7_MACROS
dv/common/asap7_macro_models.sv
-f dv/common/tb_cbd_ram.f
