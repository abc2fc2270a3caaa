-v models/fakeram7_128x64.v
-v models/fakeram7_2048x39.v
-v models/fakeram7_256x256.v
-v models/fakeram7_256x32.v
-v models/fakeram7_256x34.v
-v models/fakeram7_64x21.v
-v models/fakeram7_64x25.v
-v models/fakeram7_64x256.v
-v models/fakeram7_64x28.v
-v models/fakeregfile_128x64.v
-v models/fakeregfile_32x46.v
-v models/fakeregfile_64x64.v
