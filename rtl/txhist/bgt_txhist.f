bgt_tx_history.sv
