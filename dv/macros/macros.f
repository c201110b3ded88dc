fakeram7_2048x39.v
fakeram7_256x32.v
fakeram7_128x64.v
fakeregfile_128x64.v
fakeregfile_32x46.v
