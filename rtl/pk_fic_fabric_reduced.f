-f rtl/pk_fic.f
-GTOPOLOGY=0
-GPROFILE=1
