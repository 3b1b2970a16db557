-f bk_dtof_core.f
host/bk_apb_slave.sv
top/bk_dtof_sensor.sv
