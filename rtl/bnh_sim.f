-f rtl/bnh.f
-f rtl/models.f
