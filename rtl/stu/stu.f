rtl/stu/kdy_stu.v
