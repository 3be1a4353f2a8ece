rtl/ram/asap7/fakeram7_128x64.v
rtl/ram/asap7/fakeram7_2048x39.v
rtl/ram/asap7/fakeram7_256x256.v
rtl/ram/asap7/fakeram7_256x32.v
rtl/ram/asap7/fakeram7_256x34.v
rtl/ram/asap7/fakeram7_64x21.v
rtl/ram/asap7/fakeram7_64x25.v
rtl/ram/asap7/fakeram7_64x256.v
rtl/ram/asap7/fakeram7_64x28.v
rtl/ram/asap7/fakeregfile_128x64.v
rtl/ram/asap7/fakeregfile_32x46.v
rtl/ram/asap7/fakeregfile_64x64.v
