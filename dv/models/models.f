dv/models/fakeram7_64x256.v
