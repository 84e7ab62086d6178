// Synthesizable RTL of the block, shared by every build
+incdir+include
-F jnd_lib.f
// Unit files and top/jnd_top.v follow as the units land
