-f rtl/pk_fic.f
-GTOPOLOGY=1
-GPROFILE=1
