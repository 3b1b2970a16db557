// ============================================================================
// bk_dtof_sensor.f : sensor-die variant, APB4 and AXI4-Stream
// ============================================================================

-f bk_dtof_core.f
host/bk_apb_slave.sv
top/bk_dtof_sensor.sv
