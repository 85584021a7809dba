+incdir+dv/tb
dv/model/tb_model.sv
