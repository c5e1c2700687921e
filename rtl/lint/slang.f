-Weverything
-Werror
--error-limit 0
-Wno-unused-package-parameter // constants serve every unit, the testbench and the register header
-Wno-unused-package-typedef // types serve every unit, the testbench and the register header
-Wno-useless-cast // a size cast in parameterized code is needed at other parameter values
-Wno-sign-compare // genvars and loop indices are signed, and their unsigned compare is intended
--suppress-warnings dv/models/ // macro simulation models are testbench code, not shipped RTL
