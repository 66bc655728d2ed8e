+incdir+../model
+incdir+.
+incdir+../tests
../model/bgt_model_pkg.sv
bgt_tb_if.sv
bgt_tb_pkg.sv
../tests/bgt_tests_pkg.sv
bgt_tb_top.sv
