tb_lbo_cluster_label.sv
