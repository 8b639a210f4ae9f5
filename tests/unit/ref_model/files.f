--top-module tb_ref_model
+incdir+tests/top
rtl/ps2_host_pkg.sv
tests/unit/ref_model/tb_ref_model.sv
