dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/models/fakeram_256x64.v
dv/models/fakeram7_128x64.v
