dv/ram/fakeram_512x8.v
dv/ram/fakeram_256x64.v
