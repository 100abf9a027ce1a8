rtl/stu/kdy_stu_row.v
rtl/stu/kdy_stu.v
