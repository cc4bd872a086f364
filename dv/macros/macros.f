dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x32.v
