-f rtl/common/files.f
-f rtl/swm/chroma.f
