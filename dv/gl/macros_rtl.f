+define+WME_ASAP7_MACROS
dv/gl/fakeregfile_128x64.sv
dv/gl/fakeregfile_32x46.sv
dv/gl/fakeram7_256x32.sv
-f dv/tb/files.f
