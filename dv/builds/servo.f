-f rtl/jd_sim_models.f
-f rtl/jd_top.f
dv/sva/jd_time_base_sva.sv
+incdir+dv/env
+incdir+dv/tb_servo
dv/env/jd_env_pkg.sv
dv/tb_servo/tb_servo_if.sv
dv/tb_servo/jd_servo_tests_pkg.sv
dv/tb_servo/tb_servo.sv
-CFLAGS -O2
dv/coverage/jd_cov_monitors.sv
