dv/common/rk_adc_driver.sv
dv/common/rk_axil_master.sv
dv/common/rk_llr_sink.sv
dv/checkers/rk_rx_chk.sv
-f rtl/rk_rx.f
