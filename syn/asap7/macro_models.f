syn/asap7/models/fakeram7_128x64.sv
syn/asap7/models/fakeram7_2048x39.sv
syn/asap7/models/fakeram7_256x256.sv
syn/asap7/models/fakeram7_256x32.sv
syn/asap7/models/fakeram7_256x34.sv
syn/asap7/models/fakeram7_64x21.sv
syn/asap7/models/fakeram7_64x25.sv
syn/asap7/models/fakeram7_64x256.sv
syn/asap7/models/fakeram7_64x28.sv
syn/asap7/models/fakeregfile_128x64.sv
syn/asap7/models/fakeregfile_32x46.sv
syn/asap7/models/fakeregfile_64x64.sv
syn/asap7/models/pk_fakeram_model.sv
syn/asap7/models/pk_fakeregfile_model.sv
