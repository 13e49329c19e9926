-f rtl/gx_target.f
-f dv/models/models.f
dv/target/gx_target_env_pkg.sv
dv/target/gx_target_tb.sv
