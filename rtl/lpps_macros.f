rtl/lib/macros/fakeram_32x46.v
rtl/lib/macros/fakeram7_128x64.v
rtl/lib/macros/fakeram_256x64.v
rtl/lib/macros/fakeram_256x128.v
rtl/lib/macros/fakeram7_256x256.v
rtl/lib/macros/fakeram_512x8.v
rtl/lib/macros/fakeram7_2048x39.v
rtl/lib/macros/fakeregfile_32x46.v
rtl/lib/macros/fakeregfile_64x64.v
rtl/lib/macros/fakeregfile_128x64.v
