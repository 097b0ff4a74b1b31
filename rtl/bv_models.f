rtl/lib/sim/fakeregfile_128x64.v
