// A width cast in parameterized code is an identity for some parameter values.
-Wno-useless-cast
