# Compressed views with rows of one pixel after the first row
$(eval $(call top_test,compress.one_pixel_rows,default,test_compress_rows,test_one_pixel_rows,))
