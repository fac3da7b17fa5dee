rtl/macros/fakeregfile_128x64.sv
