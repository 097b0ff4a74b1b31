rtl/lib/fakeregfile_128x64_model.v
