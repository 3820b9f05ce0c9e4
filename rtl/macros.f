rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeregfile_128x64.v
