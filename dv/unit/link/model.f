+define+LPPS_TB_LINK_TX=lpps_link_tb_model_tx
+define+LPPS_TB_LINK_RX=lpps_link_tb_model_rx
dv/unit/link/lpps_link_tb_model_tx.sv
dv/unit/link/lpps_link_tb_model_rx.sv
