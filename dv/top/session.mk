# Session bring-up tests
