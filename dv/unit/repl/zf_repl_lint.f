-f rtl/repl.f
-f dv/macros.f
