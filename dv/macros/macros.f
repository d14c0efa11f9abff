dv/macros/bc_fakeram_model.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/ICGx1_ASAP7_75t_R.sv
dv/macros/DFFASRHQNx1_ASAP7_75t_R.sv
